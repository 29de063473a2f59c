// Recovery unit with the sequencer watchdogs, the local watchdog and error detection.
module pls_ras
  import pls_pkg::*;
#(
    parameter bit GROUP_ENABLE = 1'b0
) (
    input logic         clk,
    input logic         rst_n,
    input socket_t      socket_id,
    input socket_t      master_socket,  // the system master
    // Read only with GROUP_ENABLE
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         multi_group,    // the system has more than one group
    input socket_mask_t relays,         // group masters other than the system master
    /* verilator lint_on UNUSEDSIGNAL */
    input timer_cfg_t   timers,

    pls_watch_if.ras       watch,
    pls_localwd_if.ras     localwd,
    pls_linkstat_if.mon    linkstat,
    pls_holder_if.mon      holder,
    pls_msg_rx_if.consumer msg_rx,
    pls_event_if.ras       events,

    output logic err_valid  // an error was detected since reset
);

  // Error sources in log priority order
  localparam int unsigned EvAbort = 0;  // one per source socket
  localparam int unsigned EvTorn = EvAbort + MaxSockets;
  localparam int unsigned EvLocal = EvTorn + 1;
  localparam int unsigned EvReplay = EvLocal + 1;
  localparam int unsigned EvFault = EvReplay + 1;  // with GROUP_ENABLE only
  localparam int unsigned EvAccess = EvFault + int'(GROUP_ENABLE);
  localparam int unsigned EvStuck = EvAccess + 1;  // one per source socket
  localparam int unsigned NumEvents = EvStuck + MaxSockets;
  localparam int unsigned EventCountW = $clog2(NumEvents + 1);
  localparam int unsigned SumW = TimerW + 4;

  typedef logic [EventCountW-1:0] event_count_t;

  // The content of a Fault is acted on when it is delivered, so a replay of
  // the Fault itself is only logged.
  function automatic logic aborts_epoch(msg_type_e mtype);
    return !(mtype inside {MsgLockReq, MsgDeny, MsgUnlock, MsgInit, MsgInitAck}) &&
        !(GROUP_ENABLE && mtype == MsgFault);
  endfunction

  // Messages that only the master's sequencer sends over a link
  function automatic logic master_sends(msg_type_e mtype);
    return mtype inside {MsgStopReq, MsgGrant, MsgFlush, MsgAbort, MsgResume};
  endfunction

  // The settle timer belongs to the stop controller and the access timer to
  // the executor. The holder reaches the log through the Abort message, and
  // the log keeps only the first line of a torn pair.
  logic unused_inputs;

  assign unused_inputs = ^{
    timers.ack_interval,
    timers.link_down_replays,
    timers.access_timeout,
    timers.settle_time,
    watch.holder,
    holder.torn_addr1
  };

  logic master;

  assign master = socket_id == master_socket;

  // LIMITS OF THE EPOCH
  // The master's limits are copied every cycle together with the local
  // watchdog limit derived from them, and latched from that copy when
  // StopReq is queued, so the StopReq and the watchdogs see one setting.
  typedef logic [SumW-1:0] sum_t;

  localparam int unsigned TailBase = TailAccesses * AccessLimitMax;
  localparam int unsigned LinkDefault = int'(TimerCfgDefault.link_timeout);
  localparam timer_t FloorDefault = timer_t'(TailBase + LinkDefault);
  localparam timer_t AbortDefault = FloorDefault > TimerCfgDefault.abort_ack_timeout ?
      FloorDefault : TimerCfgDefault.abort_ack_timeout;
  localparam timer_t InitFloorDefault = timer_t'(HoldLimitMax + TailBase + 2 * LinkDefault);
  localparam timer_t InitDefault = InitFloorDefault > TimerCfgDefault.init_timeout ?
      InitFloorDefault : TimerCfgDefault.init_timeout;
  localparam timer_t HoldDefault = TimerCfgDefault.hold_timeout > timer_t'(HoldLimitMax) ?
      timer_t'(HoldLimitMax) : TimerCfgDefault.hold_timeout;

  // Every path from a relayed member to the system master crosses two links
  localparam timer_t FloorGroups = timer_t'(TailBase + 3 * LinkDefault);
  localparam timer_t AbortGroups = FloorGroups > TimerCfgDefault.abort_ack_timeout ?
      FloorGroups : TimerCfgDefault.abort_ack_timeout;
  localparam timer_t InitFloorGroups = timer_t'(HoldLimitMax + TailBase + 4 * LinkDefault);
  localparam timer_t InitGroups = InitFloorGroups > TimerCfgDefault.init_timeout ?
      InitFloorGroups : TimerCfgDefault.init_timeout;

  logic groups;

  assign groups = GROUP_ENABLE && multi_group;

  timer_t copy_stop_q;
  timer_t copy_hold_q;
  timer_t copy_flush_q;
  timer_t copy_abort_q;
  timer_t copy_init_q;
  timer_t copy_link_q;
  timer_t copy_floor_q;
  timer_t copy_init_floor_q;
  timer_t copy_local_q;
  timer_t epoch_stop_q;
  timer_t epoch_hold_q;
  timer_t epoch_flush_q;
  timer_t epoch_abort_q;
  timer_t epoch_link_q;
  timer_t init_limit_q;
  timer_t hold_in_use;
  sum_t   floor_sum;
  sum_t   init_floor_sum;
  sum_t   derived_sum;
  sum_t   link_terms;  // four link timeouts, or nine with groups
  sum_t   group_links;  // the two further link timeouts of a relayed path

  // A committed pair of MMIO lines has six timed accesses after its commit
  // point, each bounded by the hardware maximum, so the floors need no
  // register of another copy. The local limit adds the floor to the
  // programmed abort-ack limit instead of taking the larger of the two, to
  // keep the sum in one cycle, and counts the flush twice for a flush run
  // again after an abort.
  if (GROUP_ENABLE) begin : g_floor_groups
    assign group_links = groups ? sum_t'({timers.link_timeout, 1'b0}) : '0;
    assign link_terms = groups ?
        sum_t'({timers.link_timeout, 3'b000}) + sum_t'(timers.link_timeout) :
        sum_t'({timers.link_timeout, 2'b00});
  end else begin : g_floor
    assign group_links = '0;
    assign link_terms  = sum_t'({timers.link_timeout, 2'b00});
  end

  assign hold_in_use = timers.hold_timeout > timer_t'(HoldLimitMax) ?
      timer_t'(HoldLimitMax) : timers.hold_timeout;
  assign floor_sum = sum_t'(TailBase) + sum_t'(timers.link_timeout) + group_links;
  assign init_floor_sum = sum_t'(HoldLimitMax + TailBase) + sum_t'({timers.link_timeout, 1'b0}) +
      group_links;
  assign derived_sum = sum_t'(timers.stop_timeout) + sum_t'(hold_in_use) +
      sum_t'({timers.flush_timeout, 1'b0}) + sum_t'(timers.abort_ack_timeout) +
      sum_t'(TailBase) + link_terms;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_stop_q       <= TimerCfgDefault.stop_timeout;
      copy_hold_q       <= HoldDefault;
      copy_flush_q      <= TimerCfgDefault.flush_timeout;
      copy_abort_q      <= TimerCfgDefault.abort_ack_timeout;
      copy_init_q       <= TimerCfgDefault.init_timeout;
      copy_link_q       <= TimerCfgDefault.link_timeout;
      copy_floor_q      <= groups ? FloorGroups : FloorDefault;
      copy_init_floor_q <= groups ? InitFloorGroups : InitFloorDefault;
      copy_local_q      <= TimerCfgDefault.local_timeout;
      epoch_stop_q      <= TimerCfgDefault.stop_timeout;
      epoch_hold_q      <= HoldDefault;
      epoch_flush_q     <= TimerCfgDefault.flush_timeout;
      epoch_abort_q     <= groups ? AbortGroups : AbortDefault;
      epoch_link_q      <= TimerCfgDefault.link_timeout;
    end else begin
      copy_stop_q <= timers.stop_timeout;
      copy_hold_q <= hold_in_use;
      copy_flush_q <= timers.flush_timeout;
      copy_abort_q <= timers.abort_ack_timeout;
      copy_init_q <= timers.init_timeout;
      copy_link_q <= timers.link_timeout;
      copy_floor_q <= floor_sum[SumW-1:TimerW] != '0 ? '1 : floor_sum[TimerW-1:0];
      copy_init_floor_q <= init_floor_sum[SumW-1:TimerW] != '0 ? '1 : init_floor_sum[TimerW-1:0];
      copy_local_q <= derived_sum[SumW-1:TimerW] != '0 ? '1 : derived_sum[TimerW-1:0];
      if (watch.stop_latch) begin
        epoch_stop_q  <= copy_stop_q;
        epoch_hold_q  <= copy_hold_q;
        epoch_flush_q <= copy_flush_q;
        epoch_abort_q <= copy_floor_q > copy_abort_q ? copy_floor_q : copy_abort_q;
        epoch_link_q  <= copy_link_q;
      end
    end
  end

  // The init phase starts in the first cycle after reset, so the limit
  // resets to the one of the default registers.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_limit_q <= groups ? InitGroups : InitDefault;
    end else begin
      init_limit_q <= copy_init_floor_q > copy_init_q ? copy_init_floor_q : copy_init_q;
    end
  end

  assign watch.init_limit  = init_limit_q;
  assign watch.local_limit = copy_local_q;
  assign watch.link_limit  = copy_link_q;
  assign watch.hold_limit  = epoch_hold_q;

  // UNREACHABLE HOLDER
  // A holder that no message reaches still commits within the hold limit of
  // its Grant and ends its tail within six access maxima. The bound counts
  // one link timeout for the Grant and one for the answer, each doubled over
  // a relayed path, and is not saturated to the timer width.
  sum_t holder_bound_q;
  sum_t holder_elapsed_q;
  logic holder_granted_q;  // Grant of the open epoch has left
  logic holder_clear_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holder_bound_q   <= '1;
      holder_elapsed_q <= '0;
      holder_granted_q <= 1'b0;
      holder_clear_q   <= 1'b0;
    end else begin
      holder_bound_q <= sum_t'(TailBase) + sum_t'(epoch_hold_q) +
          sum_t'({epoch_link_q, 1'b0}) + (groups ? sum_t'({epoch_link_q, 1'b0}) : '0);
      if (watch.stop_latch || watch.grant_sent) begin
        holder_elapsed_q <= '0;
        holder_granted_q <= watch.grant_sent;
        holder_clear_q   <= 1'b0;
      end else begin
        if (holder_elapsed_q != '1) begin
          holder_elapsed_q <= holder_elapsed_q + sum_t'(1);
        end
        holder_clear_q <= holder_granted_q && holder_elapsed_q >= holder_bound_q;
      end
    end
  end

  assign watch.holder_clear = holder_clear_q;

  // RELAYED REPLAY REPORTS
  // A relay's Fault reports a replay on one of its member links. A Fault for
  // a member's restart is the sequencer's.
  logic      fault_valid;
  msg_type_e fault_type;
  epoch_t    fault_epoch;
  socket_t   fault_socket;
  logic      fault_open;

  always_comb begin
    fault_valid  = 1'b0;
    fault_type   = MsgLockReq;
    fault_epoch  = '0;
    fault_socket = '0;
    for (int s = MaxSockets - 1; s >= 0; s--) begin
      if (GROUP_ENABLE && msg_rx.valid[s] && relays[s] && msg_rx.msg[s].mtype == MsgFault &&
          msg_lost_type(
              msg_rx.msg[s]
          ) != MsgInit) begin
        fault_valid  = 1'b1;
        fault_type   = msg_lost_type(msg_rx.msg[s]);
        fault_epoch  = msg_rx.msg[s].epoch;
        fault_socket = msg_fault_socket(msg_rx.msg[s]);
      end
    end
  end

  assign fault_open = aborts_epoch(fault_type) && fault_epoch == watch.epoch;

  // SEQUENCER WATCHDOGS
  seq_phase_e   phase_q;
  epoch_t       epoch_q;
  timer_t       phase_elapsed_q;  // cycles since the phase was entered
  logic         phase_requested_q;  // an abort was already requested in this phase
  logic         phase_changed;
  logic         watched;
  timer_t       phase_limit;
  abort_cause_e phase_cause;
  logic         phase_expired;
  logic         replay_delivered;
  logic         replay_sent;
  logic         link_loss;
  logic         abort_request;

  assign phase_changed = watch.phase != phase_q || watch.epoch != epoch_q;

  always_comb begin
    watched     = 1'b1;
    phase_limit = epoch_stop_q;
    phase_cause = CauseStopTimeout;
    unique case (watch.phase)
      PhaseStop: begin
        phase_limit = epoch_stop_q;
        phase_cause = CauseStopTimeout;
      end
      PhaseHold: begin
        phase_limit = epoch_hold_q;
        phase_cause = CauseHoldTimeout;
      end
      PhaseFlush: begin
        phase_limit = epoch_flush_q;
        phase_cause = CauseFlushTimeout;
      end
      // The sequencer reads a request during the abort as the abort-ack timeout
      PhaseAbort: begin
        phase_limit = epoch_abort_q;
        phase_cause = CauseNone;
      end
      default: watched = 1'b0;
    endcase
  end

  assign phase_expired = master && watched && !phase_changed && phase_elapsed_q >= phase_limit;

  // LINK LOSS
  // A replayed message is judged in the cycle it is delivered, together with
  // anything it completes, and one of the master's own in the cycle its
  // replay round starts. The queued reports of both are only logged.
  logic [MaxSockets-1:0] replay_in;
  logic [MaxSockets-1:0] round_open;

  always_comb begin
    for (int unsigned s = 0; s < MaxSockets; s++) begin
      replay_in[s] = msg_rx.valid[s] && msg_rx.replayed[s] && msg_rx.msg[s].epoch == watch.epoch &&
          aborts_epoch(msg_rx.msg[s].mtype);
      round_open[s] = linkstat.round_valid[s] && master_sends(linkstat.round_type[s]) &&
          linkstat.round_epoch[s] == watch.epoch;
    end
  end

  assign replay_delivered = replay_in != '0;
  assign replay_sent = round_open != '0;

  // A replayed LockReq, Deny or Unlock (the commit), or a replay of an ended
  // epoch, is only logged, and so is a replay during the flush run again
  // after an abort.
  assign link_loss = master && (replay_delivered || replay_sent || fault_valid && fault_open) &&
      (watch.phase inside {PhaseStop, PhaseHold} ||
       (watch.phase == PhaseFlush && !watch.flush_again));

  // A request is raised in the cycle it is detected, so it always refers to
  // the phase and epoch that the sequencer shows in that cycle. A link loss
  // is requested even after an earlier request of the same phase, because
  // the sequencer puts only a link-loss request ahead of the completion.
  assign abort_request = rst_n &&
      ((phase_changed || !phase_requested_q) && phase_expired || link_loss);
  assign watch.abort_req = abort_request;
  assign watch.abort_cause = !abort_request ? CauseNone : link_loss ? CauseLinkLoss : phase_cause;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q           <= PhaseIdle;
      epoch_q           <= '0;
      phase_elapsed_q   <= '0;
      phase_requested_q <= 1'b0;
    end else begin
      phase_q <= watch.phase;
      epoch_q <= watch.epoch;
      if (phase_changed) begin
        phase_elapsed_q   <= timer_t'(1);
        phase_requested_q <= abort_request;
      end else begin
        if (phase_elapsed_q != '1) begin
          phase_elapsed_q <= phase_elapsed_q + 1'b1;
        end
        phase_requested_q <= phase_requested_q || abort_request;
      end
    end
  end

  // INIT PHASE BOUND
  // Four register stages keep the sums out of the watchdog compare. The
  // timers and the last StopReq change rarely, so the lag does not matter.
  localparam timer_t LinkCarriedNone = '1;
  localparam timer_t BoundDefault = timer_t'(int'(InitDefault) +
      int'(TimerCfgDefault.flush_timeout) + LinkDefault);
  localparam timer_t BoundGroups = timer_t'(int'(InitGroups) +
      int'(TimerCfgDefault.flush_timeout) + LinkDefault);
  localparam timer_t LocalRaisedDefault = BoundDefault > TimerCfgDefault.local_timeout ?
      BoundDefault : TimerCfgDefault.local_timeout;
  localparam timer_t LocalRaisedGroups = BoundGroups > TimerCfgDefault.local_timeout ?
      BoundGroups : TimerCfgDefault.local_timeout;

  timer_t link_carried_q;  // link_limit of the last StopReq
  timer_t link_use_q;
  timer_t bound_floor_q;
  sum_t   bound_tail_q;
  timer_t bound_init_q;
  timer_t init_bound_q;
  sum_t   bound_floor_sum;
  sum_t   bound_sum;

  assign bound_floor_sum = sum_t'(HoldLimitMax + TailBase) + sum_t'({link_use_q, 1'b0}) +
      (groups ? sum_t'({link_use_q, 1'b0}) : '0);
  assign bound_sum = sum_t'(bound_init_q) + bound_tail_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_use_q    <= TimerCfgDefault.link_timeout;
      bound_floor_q <= groups ? InitFloorGroups : InitFloorDefault;
      bound_tail_q  <= sum_t'(TimerCfgDefault.flush_timeout) + sum_t'(LinkDefault);
      bound_init_q  <= groups ? InitGroups : InitDefault;
      init_bound_q  <= groups ? BoundGroups : BoundDefault;
    end else begin
      link_use_q <= link_carried_q < timers.link_timeout ? link_carried_q : timers.link_timeout;
      bound_floor_q <= bound_floor_sum[SumW-1:TimerW] != '0 ? '1 : bound_floor_sum[TimerW-1:0];
      bound_tail_q <= sum_t'(timers.flush_timeout) + sum_t'(link_use_q);
      bound_init_q <= bound_floor_q > copy_init_q ? bound_floor_q : copy_init_q;
      init_bound_q <= bound_sum[SumW-1:TimerW] != '0 ? '1 : bound_sum[TimerW-1:0];
    end
  end

  // LOCAL WATCHDOG
  // Armed with the larger of the master's limit from the last StopReq and
  // this copy's own, raised to the init phase bound on the master from its
  // reset and on a copy from the master's Init or the drop of its link, each
  // until the agents run.
  timer_t local_elapsed_q;
  logic   local_fired_q;
  logic   local_expired;
  logic   local_restart;
  logic   local_raised_q;
  timer_t stop_limit_q;
  timer_t local_base_q;
  timer_t local_limit_q;

  // Only the first Init or link drop since the agents last ran restarts the
  // count. A socket cut off from the master sees its link declared down
  // again every few thousand cycles and must still be released.
  assign local_restart = localwd.init_taken && !local_raised_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_raised_q <= master;
      local_base_q <= TimerCfgDefault.local_timeout;
      local_limit_q  <= !master ? TimerCfgDefault.local_timeout :
          groups ? LocalRaisedGroups : LocalRaisedDefault;
    end else begin
      local_raised_q <= local_restart || (localwd.stopped && local_raised_q);
      local_base_q   <= stop_limit_q > timers.local_timeout ? stop_limit_q : timers.local_timeout;
      local_limit_q  <= local_raised_q && init_bound_q > local_base_q ? init_bound_q : local_base_q;
    end
  end

  // The release waits for the executor to finish its accesses, or an aborted
  // write could land after the agents run again.
  assign local_expired = rst_n && localwd.stopped && !localwd.init_taken && !local_fired_q &&
      local_elapsed_q >= local_limit_q && holder.access_idle;
  assign localwd.release_agents = local_expired;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_elapsed_q <= '0;
      local_fired_q   <= 1'b0;
    end else begin
      if (!localwd.stopped || local_restart) begin
        local_elapsed_q <= '0;
        local_fired_q   <= 1'b0;
      end else begin
        if (local_elapsed_q != '1) begin
          local_elapsed_q <= local_elapsed_q + 1'b1;
        end
        local_fired_q <= local_fired_q || local_expired;
      end
    end
  end

  // Lowest-numbered agent that has not acknowledged the stop
  logic   unacked_valid;
  agent_t unacked_agent;

  always_comb begin
    unacked_valid = 1'b0;
    unacked_agent = '0;
    for (int i = NumStopAgents - 1; i >= 0; i--) begin
      if (!localwd.agent_ack[i]) begin
        unacked_valid = 1'b1;
        unacked_agent = agent_t'(i);
      end
    end
  end

  // LAST STOP AND ABORT SEEN
  // Kept to fill the entries of a local watchdog release and of a torn write.
  epoch_t       stop_epoch_q;
  requester_t   stop_holder_q;
  abort_cause_e abort_cause_q;
  epoch_t       abort_epoch_q;
  requester_t   abort_holder_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_epoch_q   <= '0;
      stop_holder_q  <= '0;
      stop_limit_q   <= '0;
      link_carried_q <= LinkCarriedNone;
      abort_cause_q  <= CauseNone;
      abort_epoch_q  <= '0;
      abort_holder_q <= '0;
    end else begin
      for (int unsigned s = 0; s < MaxSockets; s++) begin
        if (msg_rx.valid[s] && msg_rx.msg[s].mtype == MsgStopReq) begin
          stop_epoch_q   <= msg_rx.msg[s].epoch;
          stop_holder_q  <= msg_rx.msg[s].requester;
          stop_limit_q   <= msg_rx.msg[s].local_limit;
          link_carried_q <= msg_rx.msg[s].link_limit;
        end
        if (msg_rx.valid[s] && msg_rx.msg[s].mtype == MsgAbort) begin
          abort_cause_q  <= msg_rx.msg[s].cause;
          abort_epoch_q  <= msg_rx.msg[s].epoch;
          abort_holder_q <= msg_rx.msg[s].requester;
        end
      end
    end
  end

  // ERROR EVENTS
  logic       [NumEvents-1:0] event_valid;

  // One candidate entry per source
  err_entry_t [NumEvents-1:0] event_entry;

  always_comb begin
    for (int unsigned e = 0; e < NumEvents; e++) begin
      event_entry[e] = '0;
    end

    for (int unsigned s = 0; s < MaxSockets; s++) begin
      event_valid[EvAbort+s] = msg_rx.valid[s] && msg_rx.msg[s].mtype == MsgAbort;
      event_entry[EvAbort+s].cause = msg_rx.msg[s].cause;
      event_entry[EvAbort+s].epoch = msg_rx.msg[s].epoch;
      event_entry[EvAbort+s].socket = msg_rx.msg[s].src;
      event_entry[EvAbort+s].requester = msg_rx.msg[s].requester;

      event_valid[EvStuck+s] = msg_rx.valid[s] && msg_rx.msg[s].mtype == MsgAbortAck &&
          msg_rx.msg[s].stuck_valid;
      event_entry[EvStuck+s].cause = msg_rx.msg[s].cause;
      event_entry[EvStuck+s].epoch = msg_rx.msg[s].epoch;
      event_entry[EvStuck+s].socket = GROUP_ENABLE && relays[s] ? msg_stuck_socket(msg_rx.msg[s]) :
          msg_rx.msg[s].src;
      event_entry[EvStuck+s].agent_valid = 1'b1;
      event_entry[EvStuck+s].agent = msg_rx.msg[s].stuck_agent;
    end

    event_valid[EvTorn] = holder.torn_valid;
    event_entry[EvTorn].cause = abort_cause_q;
    event_entry[EvTorn].epoch = abort_epoch_q;
    event_entry[EvTorn].socket = socket_id;
    event_entry[EvTorn].requester = abort_holder_q;
    event_entry[EvTorn].addr = holder.torn_addr0;

    event_valid[EvLocal] = local_expired;
    event_entry[EvLocal].cause = CauseLocalWatchdog;
    event_entry[EvLocal].epoch = stop_epoch_q;
    event_entry[EvLocal].socket = socket_id;
    event_entry[EvLocal].agent_valid = unacked_valid;
    event_entry[EvLocal].agent = unacked_agent;
    event_entry[EvLocal].requester = stop_holder_q;

    event_valid[EvReplay] = linkstat.replay_valid;
    event_entry[EvReplay].cause = CauseLinkLoss;
    event_entry[EvReplay].epoch = linkstat.replay_epoch;
    event_entry[EvReplay].socket = linkstat.replay_socket;

    if (GROUP_ENABLE) begin
      event_valid[EvFault] = fault_valid;
      event_entry[EvFault].cause = CauseLinkLoss;
      event_entry[EvFault].epoch = fault_epoch;
      event_entry[EvFault].socket = fault_socket;
    end

    event_valid[EvAccess] = holder.expired_valid;
    event_entry[EvAccess].cause = CauseAccessTimeout;
    event_entry[EvAccess].epoch = stop_epoch_q;
    event_entry[EvAccess].socket = socket_id;
    event_entry[EvAccess].requester = stop_holder_q;
    event_entry[EvAccess].addr = holder.expired_addr;
  end

  // REPORT
  // The highest-priority error of a cycle is reported in full and the others
  // only by number. A stuck agent is reported as a fill of its abort's entry.
  logic         pick_valid;
  err_entry_t   pick_entry;
  logic         pick_stuck;
  logic         pick_abort;
  event_count_t counted;

  always_comb begin
    pick_valid = 1'b0;
    pick_entry = '0;
    pick_stuck = 1'b0;
    pick_abort = 1'b0;
    for (int e = NumEvents - 1; e >= 0; e--) begin
      if (event_valid[e]) begin
        pick_valid = 1'b1;
        pick_entry = event_entry[e];
        pick_stuck = e >= int'(EvStuck);
        pick_abort = e < int'(EvAbort + MaxSockets);
      end
    end

    counted = '0;
    for (int unsigned e = 0; e < NumEvents; e++) begin
      counted += event_count_t'(event_valid[e]);
    end
  end

  logic         report_valid_q;
  err_entry_t   report_entry_q;
  logic         report_fill_q;
  logic         report_abort_q;
  event_count_t report_more_q;
  logic         err_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_valid_q <= 1'b0;
      report_fill_q  <= 1'b0;
      report_abort_q <= 1'b0;
      report_more_q  <= '0;
      err_valid_q    <= 1'b0;
    end else begin
      report_valid_q <= pick_valid;
      report_fill_q  <= pick_valid && pick_stuck;
      report_abort_q <= pick_valid && pick_abort;
      report_more_q  <= pick_valid ? counted - event_count_t'(1) : '0;
      err_valid_q    <= err_valid_q || pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      report_entry_q <= pick_entry;
    end
  end

  // The count of further errors saturates where eight sockets need a wider one
  logic [3:0] error_more;

  if (EventCountW > 4) begin : g_more_wide
    assign error_more = report_more_q > event_count_t'(15) ? 4'd15 : 4'(report_more_q);
  end else begin : g_more
    assign error_more = 4'(report_more_q);
  end

  // OUTPUTS
  assign events.error_valid = report_valid_q;
  assign events.error_entry = report_entry_q;
  assign events.error_fill  = report_fill_q;
  assign events.error_abort = report_abort_q;
  assign events.error_more  = error_more;
  assign err_valid          = err_valid_q;

endmodule

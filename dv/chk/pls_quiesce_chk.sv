// Bound assertions of the sequencer and the local stop controller.
module pls_quiesce_chk
  import pls_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS  = 4,
    parameter bit          GROUP_ENABLE = 1'b0
) (
    input logic    clk,
    input logic    rst_n,
    input socket_t socket_id,
    input socket_t    master_socket,
    input socket_t    local_master,   // the stop controller's master
    input socket_mask_t children,     // the system master's children, with groups
    input timer_cfg_t timers,

    input logic      [MaxSockets-1:0] rx_valid,
    input lock_msg_t [MaxSockets-1:0] rx_msg,

    input logic    seq_tx_valid,
    input logic    seq_tx_ready,
    input msg_tx_t seq_tx_flit,
    input logic    local_tx_valid,
    input logic    local_tx_ready,
    input msg_tx_t local_tx_flit,

    input logic       pick_valid,
    input logic       take,
    input logic       drop_valid,
    input seq_phase_e phase,
    input logic       tenure_valid,

    input logic flush_again,
    input logic abort_req,

    input logic         [NumStopAgents-1:0] stop,
    input logic         [NumStopAgents-1:0] flush,
    input logic         [NumStopAgents-1:0] agent_debt,
    input logic                             holder_idle,
    input logic                             holder_committed,
    input logic                             holder_debt,
    input logic                             release_agents,
    input socket_mask_t                     link_up,

    input timer_t link_limit,
    input logic   init_committed,
    input logic   init_debt,

    // Internal state
    input logic       queue_push,
    input logic       queue_ready,
    input logic [1:0] queue_count,
    input logic       seq_illegal,
    input logic       local_illegal,
    input logic       stop_take
);

  localparam socket_mask_t AllSockets = socket_mask_t'((1 << NUM_SOCKETS) - 1);
  localparam int unsigned TailCycles = 6 * 2048;  // six MMIO accesses at their maximum
  localparam int unsigned HoldMax = 16384;  // hardware maximum of the hold limit

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic is_master;
  logic seq_fire;
  logic resume_all;
  logic resume_in;

  assign is_master = socket_id == master_socket;
  assign seq_fire = seq_tx_valid && seq_tx_ready;
  assign resume_all = seq_fire && seq_tx_flit.msg.mtype == MsgResume &&
      seq_tx_flit.dst == AllSockets;
  assign resume_in = rx_valid[local_master] && rx_msg[local_master].mtype == MsgResume;

  // TENURES
  // An independent record of the epochs opened and closed on the messenger side
  logic   tenure_open_q;
  logic   started_q;
  epoch_t open_epoch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tenure_open_q <= 1'b0;
      started_q <= 1'b0;
      open_epoch_q <= '0;
    end else if (seq_fire && seq_tx_flit.msg.mtype == MsgStopReq) begin
      tenure_open_q <= 1'b1;
      started_q <= 1'b1;
      open_epoch_q <= seq_tx_flit.msg.epoch;
    end else if (resume_all) begin
      tenure_open_q <= 1'b0;
    end
  end

  // INIT PHASE
  // The init timeout in use is the larger of init_timeout and the init floor,
  // 2 x link_timeout + 16,384 + 6 x 2,048, with two more link timeouts when
  // the system has two groups. A register written during the phase reaches
  // the sequencer a few cycles later, so the lower bound takes the smallest
  // and the upper bound the largest setting seen since reset. The group terms
  // only widen the upper bound.
  socket_mask_t peers;
  socket_mask_t init_acked_q;
  logic         init_debt_q;  // an InitAck of the init phase carried debt
  logic         released_q;  // the init phase's Resume has left
  logic         peers_acked;
  logic         init_debt_now;  // an InitAck with debt in this cycle
  timer_t       init_cycles_q;
  timer_t       init_low_q;
  timer_t       init_high_q;
  timer_t       link_low_q;
  timer_t       link_high_q;
  int unsigned  floor_low;
  int unsigned  floor_high;
  int unsigned  wait_low;
  int unsigned  wait_high;

  assign peers = (GROUP_ENABLE ? children & AllSockets : AllSockets) &
      ~(socket_mask_t'(1) << master_socket);
  assign peers_acked = (init_acked_q & peers) == peers;

  always_comb begin
    init_debt_now = 1'b0;
    for (int s = 0; s < MaxSockets; s++) begin
      if (rx_valid[s] && rx_msg[s].mtype == MsgInitAck && phase == PhaseInit && peers[s] &&
          rx_msg[s].debt) begin
        init_debt_now = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_acked_q  <= '0;
      init_debt_q   <= 1'b0;
      released_q    <= 1'b0;
      init_cycles_q <= '0;
      init_low_q    <= TimerCfgDefault.init_timeout;
      init_high_q   <= TimerCfgDefault.init_timeout;
      link_low_q    <= TimerCfgDefault.link_timeout;
      link_high_q   <= TimerCfgDefault.link_timeout;
    end else begin
      init_cycles_q <= init_cycles_q + timer_t'(init_cycles_q != '1);
      if (resume_all) released_q <= 1'b1;
      if (timers.init_timeout < init_low_q) init_low_q <= timers.init_timeout;
      if (timers.init_timeout > init_high_q) init_high_q <= timers.init_timeout;
      if (timers.link_timeout < link_low_q) link_low_q <= timers.link_timeout;
      if (timers.link_timeout > link_high_q) link_high_q <= timers.link_timeout;
      for (int s = 0; s < MaxSockets; s++) begin
        if (rx_valid[s] && rx_msg[s].mtype == MsgInitAck && phase == PhaseInit) begin
          init_acked_q[s] <= 1'b1;
          if (peers[s] && rx_msg[s].debt) init_debt_q <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    floor_low  = HoldMax + TailCycles + 2 * int'(link_low_q);
    floor_high = HoldMax + TailCycles + (GROUP_ENABLE ? 4 : 2) * int'(link_high_q);
    if (floor_low > int'(timer_t'('1))) floor_low = int'(timer_t'('1));
    if (floor_high > int'(timer_t'('1))) floor_high = int'(timer_t'('1));
    wait_low  = int'(init_low_q) > floor_low ? int'(init_low_q) : floor_low;
    wait_high = int'(init_high_q) > floor_high ? int'(init_high_q) : floor_high;
  end

  a_init_floor :
  assert property (is_master && $past(
      phase
  ) == PhaseInit && phase != PhaseInit && !$past(
      peers_acked
  ) |-> $past(
      int'(init_cycles_q) >= wait_low
  ))
  else $error("init phase ended by timeout before the init floor elapsed");

  a_init_bounded :
  assert property (is_master && phase == PhaseInit |-> int'(init_cycles_q) <= wait_high)
  else $error("init phase outlasted its timeout");

  // A peer that never answered, or an answer with debt, leaves posted writes
  // that every socket flushes before the release
  a_init_flush :
  assert property (is_master && $past(
      phase
  ) == PhaseInit && phase != PhaseInit |-> phase == ($past(
      !peers_acked || init_debt_q || init_debt_now
  ) ? PhaseFlush : PhaseIdle))
  else $error("init phase ended without the flush it owes, or with one it does not owe");

  a_init_release :
  assert property (seq_fire && !released_q |-> seq_tx_flit.msg.mtype == MsgFlush || resume_all)
  else $error("a socket was released, stopped or aborted before the init phase's Resume");

  // LIMITS CARRIED
  // StopReq carries the link timeout and Grant the hold limit in use, both as
  // set one cycle before the StopReq was queued
  timer_cfg_t timers_q;
  timer_t     epoch_link_q;
  timer_t     epoch_hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timers_q     <= TimerCfgDefault;
      epoch_link_q <= TimerCfgDefault.link_timeout;
      epoch_hold_q <= TimerCfgDefault.hold_timeout;
    end else begin
      timers_q <= timers;
      if (take) begin
        epoch_link_q <= timers_q.link_timeout;
        epoch_hold_q <= int'(timers_q.hold_timeout) > HoldMax ? timer_t'(HoldMax) :
            timers_q.hold_timeout;
      end
    end
  end

  a_stop_link_limit :
  assert property (seq_fire && seq_tx_flit.msg.mtype == MsgStopReq |->
                   seq_tx_flit.msg.link_limit == epoch_link_q)
  else $error("StopReq does not carry the link timeout latched for its epoch");

  a_grant_hold_limit :
  assert property (seq_fire && seq_tx_flit.msg.mtype == MsgGrant |-> msg_hold_limit(
      seq_tx_flit.msg
  ) == epoch_hold_q)
  else $error("Grant does not carry the hold limit in use for its epoch");

  // LINK TIMEOUT IN USE
  logic   stop_seen_q;
  timer_t stop_link_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_seen_q <= 1'b0;
      stop_link_q <= '0;
    end else if (stop_take) begin
      stop_seen_q <= 1'b1;
      stop_link_q <= rx_msg[local_master].link_limit;
    end
  end

  a_stop_take_is_stopreq :
  assert property (stop_take |-> rx_valid[local_master] && rx_msg[local_master].mtype == MsgStopReq)
  else $error("StopReq taken from no message");

  a_link_own :
  assert property (!stop_seen_q |-> link_limit == timers.link_timeout)
  else $error("link timeout in use is not the own one before the first StopReq");

  a_link_capped :
  assert property (stop_seen_q |-> link_limit == (stop_link_q < timers.link_timeout ?
                                                  stop_link_q : timers.link_timeout))
  else $error("link timeout in use is not the smaller of the own one and the last StopReq's");

  // INITACK FIELDS
  a_init_fields :
  assert property (init_committed == holder_committed &&
                   init_debt == (holder_debt || agent_debt != '0))
  else $error("InitAck fields differ from the executor's and the root ports' state");

  // CUT-OFF HOLDER
  // A Resume of an epoch whose holder was granted and then restarted or lost
  // its link waits two link timeouts, the hold limit and the tail, as latched,
  // unless the holder's Unlock or committed AbortAck came in. Only a holder on
  // a direct link of the master is followed.
  socket_t      holder_socket_q;
  logic         granted_q;
  logic         lost_q;
  logic         unlocked_q;
  socket_mask_t link_up_q;
  int unsigned  since_grant_q;
  int unsigned  holder_bound_q;
  logic         holder_restart;
  logic         holder_unlock;
  logic         holder_abort_commit;

  assign holder_restart = tenure_open_q && holder_socket_q != master_socket &&
      (!GROUP_ENABLE || children[holder_socket_q]) &&
      ((rx_valid[holder_socket_q] && rx_msg[holder_socket_q].mtype == MsgInit) ||
       (link_up_q[holder_socket_q] && !link_up[holder_socket_q]));
  assign holder_unlock = tenure_open_q && rx_valid[holder_socket_q] &&
      rx_msg[holder_socket_q].mtype == MsgUnlock && rx_msg[holder_socket_q].epoch == open_epoch_q;
  assign holder_abort_commit = tenure_open_q && phase == PhaseAbort && rx_valid[holder_socket_q] &&
      rx_msg[holder_socket_q].mtype == MsgAbortAck && rx_msg[holder_socket_q].committed &&
      rx_msg[holder_socket_q].epoch == open_epoch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holder_socket_q <= '0;
      granted_q       <= 1'b0;
      lost_q          <= 1'b0;
      unlocked_q      <= 1'b0;
      link_up_q       <= '0;
      since_grant_q   <= 0;
      holder_bound_q  <= 0;
    end else begin
      link_up_q <= link_up;
      if (since_grant_q < 32'h7fff_ffff) since_grant_q <= since_grant_q + 1;
      if (seq_fire && seq_tx_flit.msg.mtype == MsgStopReq) begin
        holder_socket_q <= seq_tx_flit.msg.requester[RequesterW-1-:SocketW];
        granted_q       <= 1'b0;
        lost_q          <= 1'b0;
        unlocked_q      <= 1'b0;
        holder_bound_q  <= 2 * int'(epoch_link_q) + int'(epoch_hold_q) + TailCycles;
      end else begin
        if (seq_fire && seq_tx_flit.msg.mtype == MsgGrant) begin
          granted_q     <= 1'b1;
          since_grant_q <= 0;
        end
        if (granted_q && holder_restart) lost_q <= 1'b1;
        if (holder_unlock || holder_abort_commit) unlocked_q <= 1'b1;
      end
    end
  end

  a_holder_wait :
  assert property (resume_all && tenure_open_q && granted_q && lost_q && !unlocked_q |->
                   since_grant_q >= holder_bound_q)
  else $error("Resume before a cut-off holder could have ended its operation");

  // FLUSH AGAIN AFTER A RESTART
  // A peer that restarts or loses its link during a flush that is never
  // aborted is sent Flush again, and its FlushAck is awaited unless the flush
  // watchdog expires. A restart in the cycle in which the sequencer ends the
  // flush is covered by the Resume already queued, so it is taken only if the
  // flush is still on in the next cycle.
  socket_mask_t again_restart;
  socket_mask_t again_pending_q;
  socket_mask_t again_owed_q;
  socket_mask_t again_sent_q;
  logic         again_expired_q;
  logic         again_on;

  assign again_on = is_master && phase == PhaseFlush && flush_again;

  for (genvar s = 0; s < MaxSockets; s++) begin : g_again
    assign again_restart[s] = again_on && peers[s] &&
        ((rx_valid[s] && rx_msg[s].mtype == MsgInit) || (link_up_q[s] && !link_up[s]));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      again_pending_q <= '0;
      again_owed_q    <= '0;
      again_sent_q    <= '0;
      again_expired_q <= 1'b0;
    end else if (!again_on) begin
      again_pending_q <= '0;
      again_owed_q    <= '0;
      again_sent_q    <= '0;
      again_expired_q <= 1'b0;
    end else begin
      again_pending_q <= again_restart;
      if (abort_req) again_expired_q <= 1'b1;
      for (int s = 0; s < MaxSockets; s++) begin
        if (again_pending_q[s]) begin
          again_owed_q[s] <= 1'b1;
          again_sent_q[s] <= 1'b0;
        end else if (again_sent_q[s] && rx_valid[s] && rx_msg[s].mtype == MsgFlushAck) begin
          again_owed_q[s] <= 1'b0;
          again_sent_q[s] <= 1'b0;
        end else if (seq_fire && seq_tx_flit.msg.mtype == MsgFlush && seq_tx_flit.dst[s]) begin
          again_sent_q[s] <= again_owed_q[s];
        end
      end
    end
  end

  a_flush_again_restart :
  assert property (resume_all && again_owed_q != '0 |-> again_expired_q || $past(abort_req))
  else $error("flush ended without the FlushAck of a peer restarted during it");

  c_flush_again_restart :
  cover property (seq_fire && seq_tx_flit.msg.mtype == MsgFlush && (seq_tx_flit.dst & again_owed_q) != '0);

  // RUNNING SOCKET'S ABORT
  // An Abort that reaches a running socket is answered with its AbortAck,
  // unless the master's Init or a StopReq overtakes it. Cycles in which the
  // messenger holds back the previous acknowledgement do not count.
  localparam int unsigned RunningAnswerCycles = 64;

  logic        running_abort_q;
  epoch_t      running_epoch_q;
  int unsigned running_age_q;
  logic        local_fire;
  logic        local_master_msg;

  assign local_fire = local_tx_valid && local_tx_ready;
  assign local_master_msg = rx_valid[local_master];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_abort_q <= 1'b0;
      running_age_q   <= 0;
    end else if (local_master_msg && rx_msg[local_master].mtype inside {MsgInit, MsgStopReq}) begin
      running_abort_q <= 1'b0;
    end else if (local_master_msg && rx_msg[local_master].mtype == MsgAbort && stop == '0) begin
      running_abort_q <= 1'b1;
      running_epoch_q <= rx_msg[local_master].epoch;
      running_age_q   <= 0;
    end else if (running_abort_q && local_fire && local_tx_flit.msg.mtype == MsgAbortAck &&
                 local_tx_flit.msg.epoch == running_epoch_q) begin
      running_abort_q <= 1'b0;
    end else if (running_abort_q && !(local_tx_valid && !local_tx_ready)) begin
      running_age_q <= running_age_q + 1;
    end
  end

  a_running_abort :
  assert property (running_abort_q |-> running_age_q < RunningAnswerCycles)
  else $error("running socket did not answer an Abort");

  a_running_stuck :
  assert property (local_tx_valid && local_tx_flit.msg.mtype == MsgAbortAck && running_abort_q &&
                   local_tx_flit.msg.epoch == running_epoch_q && stop == '0 |->
                   !local_tx_flit.msg.stuck_valid)
  else $error("running socket reported a stuck agent");

  c_running_abort :
  cover property (running_abort_q && local_fire && local_tx_flit.msg.mtype == MsgAbortAck);

  // HANDSHAKES
  a_seq_hold :
  assert property (seq_tx_valid && !seq_tx_ready |=> seq_tx_valid && $stable(seq_tx_flit))
  else $error("sequencer message dropped or changed before ready");

  a_local_hold :
  assert property (local_tx_valid && !local_tx_ready |=> local_tx_valid && $stable(local_tx_flit))
  else $error("local acknowledgement dropped or changed before ready");

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0)
                   !rst_n |-> !seq_tx_valid && !local_tx_valid && !take && stop == '1)
  else $error("message, take or running agent during reset");

  // QUEUE
  a_queue_overflow :
  assert property (queue_push |-> queue_ready)
  else $error("sequencer queue overflow");

  a_queue_level :
  assert property (queue_count <= 2'd2 && (seq_tx_valid == (queue_count != '0)))
  else $error("sequencer queue level out of range");

  // MESSAGE SHAPES
  a_seq_master_only :
  assert property (seq_tx_valid |-> is_master)
  else $error("sequencer active on a socket that is not the master");

  a_seq_types :
  assert property (seq_tx_valid |->
                   seq_tx_flit.msg.mtype inside {MsgStopReq, MsgGrant, MsgFlush, MsgAbort,
                                                 MsgResume} &&
                   seq_tx_flit.msg.src == socket_id &&
                   seq_tx_flit.dst != '0 && (seq_tx_flit.dst & ~AllSockets) == '0)
  else $error("malformed sequencer message");

  a_local_types :
  assert property (local_tx_valid |->
                   local_tx_flit.msg.mtype inside {MsgStopAck, MsgFlushAck, MsgAbortAck} &&
                   local_tx_flit.msg.src == socket_id &&
                   local_tx_flit.dst == socket_mask_t'(1) << local_master)
  else $error("malformed local acknowledgement");

  a_grant_to_holder :
  assert property (seq_tx_valid && seq_tx_flit.msg.mtype == MsgGrant |->
                   seq_tx_flit.dst == socket_mask_t'(1) <<
                   seq_tx_flit.msg.requester[RequesterW-1-:SocketW])
  else $error("Grant not addressed to the holder's socket");

  // SINGLE HOLDER AND ONE RESUME PER STOP
  a_take_idle :
  assert property (take |-> phase == PhaseIdle && pick_valid && is_master)
  else $error("take outside the idle phase");

  a_one_tenure :
  assert property (seq_fire && seq_tx_flit.msg.mtype == MsgStopReq |-> !tenure_open_q)
  else $error("StopReq while a tenure is open");

  a_epoch_step :
  assert property (seq_fire && seq_tx_flit.msg.mtype == MsgStopReq && started_q |->
                   seq_tx_flit.msg.epoch == open_epoch_q + epoch_t'(1))
  else $error("StopReq does not open the next epoch");

  a_resume_closes :
  assert property (resume_all |->
                   (tenure_open_q && seq_tx_flit.msg.epoch == open_epoch_q) || !started_q)
  else $error("broadcast Resume that closes no open tenure");

  a_resume_single :
  assert property (seq_fire && seq_tx_flit.msg.mtype == MsgResume && !resume_all |-> !tenure_open_q)
  else $error("Resume to one socket inside an open tenure");

  a_tenure_report :
  assert property (resume_all && tenure_open_q |=> tenure_valid)
  else $error("closed tenure not reported");

  a_epoch_messages :
  assert property (seq_tx_valid && seq_tx_flit.msg.mtype inside {MsgGrant, MsgFlush, MsgAbort} |->
                   tenure_open_q && seq_tx_flit.msg.epoch == open_epoch_q ||
                   seq_tx_flit.msg.mtype == MsgFlush && !released_q)
  else $error("message of a closed epoch");

  // AGENTS
  a_stop_together :
  assert property (stop == '0 || stop == '1)
  else $error("agents stopped apart");

  a_stop_falls :
  assert property ($fell(stop[0]) |-> $past(resume_in || release_agents))
  else $error("agents released without Resume or the local watchdog");

  a_flush_root_ports :
  assert property ((flush & ~(NumStopAgents'(4'hf) << AgentRootPortBase)) == '0)
  else $error("flush raised to an agent that is not a root port");

  a_flush_stopped :
  assert property (flush != '0 |-> stop == '1)
  else $error("flush raised while the agents run");

  a_stop_ack_idle :
  assert property (local_tx_valid && !$past(
      local_tx_valid && !local_tx_ready
  ) && local_tx_flit.msg.mtype == MsgStopAck |-> $past(
      holder_idle && stop == '1
  ))
  else $error("StopAck while the executor is busy or an agent runs");

  // PROTOCOL
  // Drops that a phase can legally see are filtered out by the design
  a_seq_legal :
  assert property (!seq_illegal)
  else $error("master received a message its phase never sees");

  a_local_legal :
  assert property (!local_illegal)
  else $error("socket received a message its stop state never sees");

  a_drop_master :
  assert property (drop_valid |-> is_master)
  else $error("drop on a socket that is not the master");

  // COVERAGE
  c_abort :
  cover property (seq_fire && seq_tx_flit.msg.mtype == MsgAbort);

  c_abort_restarted :
  cover property (seq_fire && seq_tx_flit.msg.mtype == MsgAbort && !(seq_tx_flit.dst == AllSockets));

  c_flush :
  cover property (seq_fire && seq_tx_flit.msg.mtype == MsgFlush);

  c_resume_restarted :
  cover property (seq_fire && seq_tx_flit.msg.mtype == MsgResume && !resume_all);

  c_back_to_back :
  cover property (resume_all ##1 seq_fire && seq_tx_flit.msg.mtype == MsgStopReq);

  c_stuck :
  cover property (local_tx_valid && local_tx_flit.msg.mtype == MsgAbortAck &&
                  local_tx_flit.msg.stuck_valid);

  c_committed :
  cover property (local_tx_valid && local_tx_flit.msg.mtype == MsgAbortAck &&
                  local_tx_flit.msg.committed);

  c_watchdog_release :
  cover property (release_agents && stop == '1);

  c_init_flush :
  cover property (is_master && $past(phase) == PhaseInit && phase == PhaseFlush);

  c_holder_wait :
  cover property (resume_all && tenure_open_q && granted_q && lost_q && !unlocked_q);

  c_link_capped :
  cover property (stop_seen_q && stop_link_q < timers.link_timeout);

  c_init_timeout :
  cover property (is_master && $past(
      phase
  ) == PhaseInit && phase != PhaseInit && !$past(
      peers_acked
  ));

endmodule

bind pls_quiesce pls_quiesce_chk #(
    .NUM_SOCKETS (NUM_SOCKETS),
    .GROUP_ENABLE(GROUP_ENABLE)
) u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .socket_id       (socket_id),
    .master_socket   (master_socket),
    .local_master    (GROUP_ENABLE ? local_master : master_socket),
    .children        (children),
    .timers          (timers),
    .flush_again     (watch.flush_again),
    .abort_req       (watch.abort_req),
    .rx_valid        (msg_rx.valid),
    .rx_msg          (msg_rx.msg),
    .seq_tx_valid    (seq_msg_tx.valid),
    .seq_tx_ready    (seq_msg_tx.ready),
    .seq_tx_flit     (seq_tx_flit),
    .local_tx_valid  (local_msg_tx.valid),
    .local_tx_ready  (local_msg_tx.ready),
    .local_tx_flit   (local_tx_flit),
    .pick_valid      (grant.pick_valid),
    .take            (grant.take),
    .drop_valid      (grant.drop_valid),
    .phase           (watch.phase),
    .tenure_valid    (budget.tenure_valid),
    .stop            (stop),
    .flush           (flush),
    .agent_debt      (agent_debt),
    .holder_idle     (holder.idle),
    .holder_committed(holder.init_committed),
    .holder_debt     (holder.init_debt),
    .release_agents  (localwd.release_agents),
    .link_up         (linkstat.link_up),
    .link_limit      (restart.link_limit),
    .init_committed  (restart.init_committed),
    .init_debt       (restart.init_debt),
    .queue_push      (u_seq.queue_push),
    .queue_ready     (u_seq.queue_ready),
    .queue_count     (u_seq.queue_count),
    .seq_illegal     (seq_illegal),
    .local_illegal   (local_illegal),
    .stop_take       (u_local.stop_take)
);

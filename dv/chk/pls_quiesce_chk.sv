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

    input logic [NumStopAgents-1:0] stop,
    input logic [NumStopAgents-1:0] flush,
    input logic                     holder_idle,
    input logic                     release_agents,

    // Internal state
    input logic       queue_push,
    input logic       queue_ready,
    input logic [1:0] queue_count,
    input logic       seq_illegal,
    input logic       local_illegal
);

  localparam socket_mask_t AllSockets = socket_mask_t'((1 << NUM_SOCKETS) - 1);
  localparam int unsigned TailCycles = 6 * 2048;  // six MMIO accesses at their maximum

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
  // The init timeout in use is the larger of init_timeout and the tail floor,
  // 6 x 2,048 + link_timeout. A register written during the phase reaches the
  // sequencer a few cycles later, so the lower bound takes the smallest and
  // the upper bound the largest setting seen since reset.
  socket_mask_t peers;
  socket_mask_t init_acked_q;
  logic         peers_acked;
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_acked_q  <= '0;
      init_cycles_q <= '0;
      init_low_q    <= TimerCfgDefault.init_timeout;
      init_high_q   <= TimerCfgDefault.init_timeout;
      link_low_q    <= TimerCfgDefault.link_timeout;
      link_high_q   <= TimerCfgDefault.link_timeout;
    end else begin
      init_cycles_q <= init_cycles_q + timer_t'(init_cycles_q != '1);
      if (timers.init_timeout < init_low_q) init_low_q <= timers.init_timeout;
      if (timers.init_timeout > init_high_q) init_high_q <= timers.init_timeout;
      if (timers.link_timeout < link_low_q) link_low_q <= timers.link_timeout;
      if (timers.link_timeout > link_high_q) link_high_q <= timers.link_timeout;
      for (int s = 0; s < MaxSockets; s++) begin
        if (rx_valid[s] && rx_msg[s].mtype == MsgInitAck && phase == PhaseInit) begin
          init_acked_q[s] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    floor_low  = TailCycles + int'(link_low_q);
    floor_high = TailCycles + int'(link_high_q);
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
  else $error("init phase ended by timeout before the tail floor elapsed");

  a_init_bounded :
  assert property (is_master && phase == PhaseInit |-> int'(init_cycles_q) <= wait_high)
  else $error("init phase outlasted its timeout");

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
                   tenure_open_q && seq_tx_flit.msg.epoch == open_epoch_q)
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
    .clk           (clk),
    .rst_n         (rst_n),
    .socket_id     (socket_id),
    .master_socket (master_socket),
    .local_master  (GROUP_ENABLE ? local_master : master_socket),
    .children      (children),
    .timers        (timers),
    .rx_valid      (msg_rx.valid),
    .rx_msg        (msg_rx.msg),
    .seq_tx_valid  (seq_msg_tx.valid),
    .seq_tx_ready  (seq_msg_tx.ready),
    .seq_tx_flit   (seq_tx_flit),
    .local_tx_valid(local_msg_tx.valid),
    .local_tx_ready(local_msg_tx.ready),
    .local_tx_flit (local_tx_flit),
    .pick_valid    (grant.pick_valid),
    .take          (grant.take),
    .drop_valid    (grant.drop_valid),
    .phase         (watch.phase),
    .tenure_valid  (budget.tenure_valid),
    .stop          (stop),
    .flush         (flush),
    .holder_idle   (holder.idle),
    .release_agents(localwd.release_agents),
    .queue_push    (u_seq.queue_push),
    .queue_ready   (u_seq.queue_ready),
    .queue_count   (u_seq.queue_count),
    .seq_illegal   (seq_illegal),
    .local_illegal (local_illegal)
);

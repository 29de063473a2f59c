// Local stop controller that holds this socket's agents for the master.
module pls_quiesce_local
  import pls_pkg::*;
#(
    parameter bit GROUP_ENABLE = 1'b0
) (
    input logic    clk,
    input logic    rst_n,
    input socket_t socket_id,
    input socket_t master_socket,
    input timer_t  link_timeout,   // this copy's own
    // Read only with GROUP_ENABLE
    /* verilator lint_off UNUSEDSIGNAL */
    input logic    relay_active,   // this copy is a relay and its own socket the master
    /* verilator lint_on UNUSEDSIGNAL */

    // MESSAGES
    input  logic      [MaxSockets-1:0] rx_valid,
    input  lock_msg_t [MaxSockets-1:0] rx_msg,
    output logic                       tx_valid,
    input  logic                       tx_ready,
    output msg_tx_t                    tx_flit,

    // AGENTS
    output logic [NumStopAgents-1:0] stop,
    output logic [NumStopAgents-1:0] flush,
    input  logic [NumStopAgents-1:0] ack,
    input  logic [NumStopAgents-1:0] flush_done,

    // EXECUTOR
    input logic   holder_idle,
    input logic   abort_done,
    input logic   abort_committed,
    input logic   abort_debt,
    input epoch_t abort_epoch,

    // LOCAL WATCHDOG
    input  logic                     release_agents,
    output logic                     stopped,
    output logic [NumStopAgents-1:0] agent_ack,
    output logic                     init_taken,

    // LINK TIMEOUT IN USE
    output timer_t link_limit,

    // DROPPED MESSAGES
    output logic stale_event,       // epoch of another stop
    output logic unexpected_event,  // not expected in this state
    output logic rx_illegal         // a drop that the protocol never produces
);

  localparam int unsigned AckGroups = 4;
  localparam int unsigned AckGroupSize = NumStopAgents / AckGroups;

  // STATE
  logic      stop_q;
  logic      stop_prev_q;
  logic      since_reset_q;  // stopped by reset or by the master's Init, any epoch accepted
  epoch_t    stop_epoch_q;
  logic      stop_owed_q;
  logic      flush_q;
  logic      flush_prev_q;
  epoch_t    flush_epoch_q;
  logic      flush_owed_q;
  logic      abort_owed_q;
  epoch_t    abort_epoch_q;
  logic      abort_settled_q;  // the executor has answered this Abort
  logic      committed_q;
  logic      debt_q;

  // RECEIVE
  // Messages from the master are taken on arrival, so that Resume reaches
  // the agents in the next cycle. Only their type and epoch matter here.
  /* verilator lint_off UNUSEDSIGNAL */
  lock_msg_t msg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      valid;
  logic      in_epoch;
  logic      last_epoch;
  logic      stop_in;
  logic      flush_in;
  logic      abort_in;
  logic      resume_in;
  logic      init_in;
  logic      stop_take;
  logic      flush_take;
  logic      abort_take;
  logic      resume_take;
  logic      stale;
  logic      unexpected;

  assign msg = rx_msg[master_socket];
  assign valid = rx_valid[master_socket];
  assign last_epoch = msg.epoch == stop_epoch_q;
  assign in_epoch = since_reset_q || (stop_q && last_epoch);

  assign stop_in = valid && msg.mtype == MsgStopReq;
  assign flush_in = valid && msg.mtype == MsgFlush;
  assign abort_in = valid && msg.mtype == MsgAbort;
  assign resume_in = valid && msg.mtype == MsgResume;
  // On an active relay's copy the relay restarts its own socket with an Init
  // on the loopback.
  assign init_in = valid && msg.mtype == MsgInit &&
      (socket_id != master_socket || (GROUP_ENABLE && relay_active));

  // A StopReq that meets the local watchdog's release is taken as the next stop
  assign stop_take = stop_in && (!stop_q || since_reset_q || release_agents);
  assign flush_take = flush_in && in_epoch;
  // A socket released by its local watchdog after its link dropped never took
  // the StopReq of the epoch that the master then aborts. It answers that
  // Abort and keeps running.
  assign abort_take = abort_in && (in_epoch || !stop_q);
  assign resume_take = resume_in && in_epoch;

  // The epoch of the last StopReq taken stays current after a release, so a
  // released socket counts a message of that epoch as unexpected and one of
  // any other epoch as stale.
  assign stale = (flush_in || abort_in || resume_in) && !since_reset_q && !last_epoch;
  assign unexpected = (stop_in && !stop_take) ||
      ((flush_in || abort_in || resume_in) && !stop_q && last_epoch);

  // A released socket can see any Flush, Abort or Resume late, because a cut
  // link delays them past the local watchdog. Only a drop while stopped is
  // outside the protocol.
  assign rx_illegal = (stale || unexpected) && stop_q;

  // STOP
  logic release_now;

  assign release_now = (resume_take || release_agents) && !stop_take && !init_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_q        <= 1'b1;
      stop_prev_q   <= 1'b1;
      since_reset_q <= 1'b1;
      stop_epoch_q  <= '0;
    end else begin
      stop_prev_q <= stop_q;
      if (init_in) begin
        stop_q        <= 1'b1;
        since_reset_q <= 1'b1;
      end else if (stop_take) begin
        stop_q        <= 1'b1;
        since_reset_q <= 1'b0;
        stop_epoch_q  <= msg.epoch;
      end else if (release_now) begin
        stop_q        <= 1'b0;
        since_reset_q <= 1'b0;
      end
    end
  end

  // LINK LIMIT
  // The master's link timeout from the last StopReq taken caps this copy's
  // own, so a replay is reported before the master's watchdog fires.
  logic   link_capped_q;
  timer_t link_carried_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_capped_q  <= 1'b0;
      link_carried_q <= '0;
    end else if (stop_take) begin
      link_capped_q  <= 1'b1;
      link_carried_q <= msg.link_limit;
    end
  end

  assign link_limit = link_capped_q && link_carried_q < link_timeout ? link_carried_q : link_timeout;

  // Agents see stop through reset, before the first edge sets the flop
  assign stop = {NumStopAgents{stop_q || !rst_n}};
  assign stopped = stop_q;
  assign init_taken = init_in;

  // ACKNOWLEDGE TREE
  // An acknowledgement counts only if stop was high in its cycle and the
  // cycle before. A stop that falls for one cycle can otherwise see an ack
  // that an agent has not yet dropped.
  logic                     sample_live;
  logic [NumStopAgents-1:0] ack_s1_q;
  logic                     live_s1_q;
  logic [    AckGroups-1:0] group_s2_q;
  logic                     live_s2_q;
  logic [NumStopAgents-1:0] acked_q;  // acknowledged since stop rose
  logic                     all_acked;

  assign sample_live = stop_q && stop_prev_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_s1_q   <= '0;
      live_s1_q  <= 1'b0;
      group_s2_q <= '0;
      live_s2_q  <= 1'b0;
      acked_q    <= '0;
    end else begin
      ack_s1_q  <= ack;
      live_s1_q <= sample_live;
      for (int g = 0; g < AckGroups; g++) begin
        group_s2_q[g] <= &ack_s1_q[g*AckGroupSize+:AckGroupSize];
      end
      live_s2_q <= live_s1_q && stop_q;
      acked_q   <= stop_q ? acked_q | (ack_s1_q & {NumStopAgents{live_s1_q}}) : '0;
    end
  end

  assign all_acked = &group_s2_q && live_s2_q && stop_q;
  assign agent_ack = acked_q;

  // FLUSH
  // Only root ports hold posted writes. The other agents tie flush_done high.
  logic flush_live;
  logic flushed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_q       <= 1'b0;
      flush_prev_q  <= 1'b0;
      flush_epoch_q <= '0;
      flushed_q     <= 1'b0;
    end else begin
      flush_prev_q <= flush_q;
      flushed_q    <= &flush_done && flush_live;
      if (init_in || release_now) begin
        flush_q <= 1'b0;
      end else if (flush_take) begin
        flush_q       <= 1'b1;
        flush_epoch_q <= msg.epoch;
      end
    end
  end

  assign flush_live = flush_q && flush_prev_q;

  for (genvar a = 0; a < NumStopAgents; a++) begin : g_flush
    if (a >= AgentRootPortBase && a < AgentRootPortBase + NumRootPorts) begin : g_root
      assign flush[a] = flush_q;
    end else begin : g_other
      assign flush[a] = 1'b0;
    end
  end

  // ABORT
  // Every Abort is answered by the executor with a pulse naming its epoch.
  // The stuck agent is taken at that pulse, before a Resume after the
  // abort-ack timeout can clear the acknowledgements.
  logic   stuck_valid;
  agent_t stuck_agent;
  logic   stuck_valid_q;
  agent_t stuck_agent_q;
  logic   settle_now;

  always_comb begin
    stuck_valid = 1'b0;
    stuck_agent = '0;
    for (int a = NumStopAgents - 1; a >= 0; a--) begin
      if (!acked_q[a]) begin
        stuck_valid = 1'b1;
        stuck_agent = agent_t'(a);
      end
    end
  end

  assign settle_now = abort_done && abort_owed_q && !abort_take && abort_epoch == abort_epoch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_settled_q <= 1'b0;
      abort_epoch_q   <= '0;
    end else if (abort_take) begin
      abort_settled_q <= 1'b0;
      abort_epoch_q   <= msg.epoch;
    end else if (settle_now) begin
      abort_settled_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (settle_now) begin
      committed_q   <= abort_committed;
      debt_q        <= abort_debt;
      stuck_valid_q <= stuck_valid && stop_q;  // a running socket has no stuck agent
      stuck_agent_q <= stuck_agent;
    end
  end

  // SEND
  // The output register holds one message until the messenger takes it.
  // StopAck goes before FlushAck and AbortAck when several are due.
  logic send_free;
  logic send_stop;
  logic send_flush;
  logic send_abort;

  assign send_free  = !tx_valid || tx_ready;
  assign send_stop  = send_free && stop_owed_q && all_acked && holder_idle;
  assign send_flush = send_free && !send_stop && flush_owed_q && flushed_q;
  assign send_abort = send_free && !send_stop && !send_flush && abort_owed_q && abort_settled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_owed_q  <= 1'b0;
      flush_owed_q <= 1'b0;
      abort_owed_q <= 1'b0;
    end else if (init_in) begin
      stop_owed_q  <= 1'b0;
      flush_owed_q <= 1'b0;
      abort_owed_q <= 1'b0;
    end else begin
      if (stop_take) begin
        stop_owed_q <= 1'b1;
      end else if (send_stop || release_now) begin
        stop_owed_q <= 1'b0;
      end
      if (flush_take) begin
        flush_owed_q <= 1'b1;
      end else if (send_flush || release_now) begin
        flush_owed_q <= 1'b0;
      end
      if (abort_take) begin
        abort_owed_q <= 1'b1;
      end else if (send_abort) begin
        abort_owed_q <= 1'b0;
      end
    end
  end

  msg_tx_t send_flit;
  logic    tx_valid_q;
  msg_tx_t tx_flit_q;

  always_comb begin
    send_flit = '0;
    send_flit.dst = socket_mask_t'(1) << master_socket;
    send_flit.msg.src = socket_id;
    if (send_stop) begin
      send_flit.msg.mtype = MsgStopAck;
      send_flit.msg.epoch = stop_epoch_q;
    end else if (send_flush) begin
      send_flit.msg.mtype = MsgFlushAck;
      send_flit.msg.epoch = flush_epoch_q;
    end else begin
      send_flit.msg.mtype = MsgAbortAck;
      send_flit.msg.epoch = abort_epoch_q;
      send_flit.msg.committed = committed_q;
      send_flit.msg.debt = debt_q;
      send_flit.msg.stuck_valid = stuck_valid_q;
      send_flit.msg.stuck_agent = stuck_agent_q;
      if (GROUP_ENABLE) begin
        send_flit.msg = msg_set_stuck_socket(send_flit.msg, socket_id);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_valid_q <= 1'b0;
    end else if (send_free) begin
      tx_valid_q <= send_stop || send_flush || send_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (send_stop || send_flush || send_abort) begin
      tx_flit_q <= send_flit;
    end
  end

  assign tx_valid = rst_n && tx_valid_q;
  assign tx_flit  = tx_flit_q;

  // EVENTS
  logic stale_q;
  logic unexpected_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_q <= 1'b0;
      unexpected_q <= 1'b0;
    end else begin
      stale_q <= stale;
      unexpected_q <= unexpected;
    end
  end

  assign stale_event = stale_q;
  assign unexpected_event = unexpected_q;

endmodule

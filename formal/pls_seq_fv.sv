// Formal harness of the global sequencer.
module pls_seq_fv
  import pls_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = 2
) (
    input logic clk,

    // FREE INPUTS
    input logic         [MaxSockets-1:0] rx_valid,
    input lock_msg_t    [MaxSockets-1:0] rx_msg,
    input logic                          tx_ready,
    input logic                          pick_valid,
    input requester_t                    pick_requester,
    input tenant_t                       pick_tenant,
    input lock_class_e                   pick_class,
    input logic                          abort_req,
    input abort_cause_e                  abort_cause,
    input socket_mask_t                  link_up,
    input timer_t                        init_limit,
    input logic                          holder_clear
);
  // RESET
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // UNIT
  logic               tx_valid;
  msg_tx_t            tx_flit;
  logic               take;
  logic               drop_valid;
  socket_t            drop_socket;
  logic               grant_valid;
  tenant_t            grant_tenant;
  logic               tenure_valid;
  tenant_t            tenure_tenant;
  qcount_t            tenure_cycles;
  seq_phase_e         phase;
  epoch_t             epoch;
  requester_t         holder;
  logic         [2:0] stale;
  logic         [2:0] unexpected;
  logic               stop_latch;
  logic               grant_sent;
  logic               abort_sent;
  abort_cause_e       abort_sent_cause;
  logic               rx_illegal;
  logic               flush_again;

  pls_quiesce_seq #(
      .NUM_SOCKETS(NUM_SOCKETS)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .socket_id       ('0),
      .master_socket   ('0),
      .init_limit      (init_limit),
      .rx_valid        (rx_valid),
      .rx_msg          (rx_msg),
      .tx_valid        (tx_valid),
      .tx_ready        (tx_ready),
      .tx_flit         (tx_flit),
      .pick_valid      (pick_valid),
      .pick_requester  (pick_requester),
      .pick_tenant     (pick_tenant),
      .pick_class      (pick_class),
      .take            (take),
      .drop_valid      (drop_valid),
      .drop_socket     (drop_socket),
      .grant_valid     (grant_valid),
      .grant_tenant    (grant_tenant),
      .tenure_valid    (tenure_valid),
      .tenure_tenant   (tenure_tenant),
      .tenure_cycles   (tenure_cycles),
      .phase           (phase),
      .epoch           (epoch),
      .holder          (holder),
      .abort_req       (abort_req),
      .abort_cause     (abort_cause),
      .link_up         (link_up),
      .local_limit     ('0),
      .link_limit      ('0),
      .hold_limit      ('0),
      .holder_clear    (holder_clear),
      .flush_again     (flush_again),
      .stop_latch      (stop_latch),
      .grant_sent      (grant_sent),
      .stale           (stale),
      .unexpected      (unexpected),
      .abort_sent      (abort_sent),
      .abort_sent_cause(abort_sent_cause),
      .rx_illegal      (rx_illegal)
  );

  // TENURE TRACKING
  logic sent_stop;
  logic sent_resume;
  logic open;  // StopReq sent and its Resume not yet
  logic taken;  // take seen and its StopReq not yet

  assign sent_stop   = tx_valid && tx_ready && tx_flit.msg.mtype == MsgStopReq;
  assign sent_resume = tx_valid && tx_ready && tx_flit.msg.mtype == MsgResume;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open  <= 1'b0;
      taken <= 1'b0;
    end else begin
      if (sent_stop) open <= 1'b1;
      else if (sent_resume) open <= 1'b0;
      if (take) taken <= 1'b1;
      else if (sent_stop) taken <= 1'b0;
    end
  end

  // ENVIRONMENT
  always_comb begin
    for (int s = 0; s < MaxSockets; s++) begin
      if (rx_valid[s]) begin
        assume (s < NUM_SOCKETS);
        assume (rx_msg[s].src == socket_t'(s));
      end
    end
    if (!rst_n) assume (rx_valid == '0);
    assume (init_limit < timer_t'(16));
  end

  // INIT PHASE TRACKING
  // The peer's InitAck ends the phase early. Without it the phase lasts at
  // least the init limit shown in its last cycle. The limit is kept below 16
  // so that the proof closes, and the counter saturates above it.
  localparam int unsigned InitCountW = 5;

  typedef logic [InitCountW-1:0] init_count_t;

  logic        init_acked;
  logic        init_debt;
  logic        was_debt;
  init_count_t init_cycles;
  logic        was_init;
  logic        was_acked;
  init_count_t was_cycles;
  timer_t      was_limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_acked  <= 1'b0;
      init_debt   <= 1'b0;
      init_cycles <= '0;
      was_init    <= 1'b0;
    end else begin
      init_cycles <= init_cycles + init_count_t'(init_cycles != '1);
      if (rx_valid[1] && rx_msg[1].mtype == MsgInitAck && phase == PhaseInit) begin
        init_acked <= 1'b1;
        if (rx_msg[1].debt) init_debt <= 1'b1;
      end
      was_init <= phase == PhaseInit;
    end
    was_acked <= init_acked;
    was_debt   <= init_debt || (rx_valid[1] && rx_msg[1].mtype == MsgInitAck &&
                                phase == PhaseInit && rx_msg[1].debt);
    was_cycles <= init_cycles;
    was_limit <= init_limit;
  end

  // RELEASE AFTER THE INIT PHASE
  localparam socket_mask_t AllSockets = socket_mask_t'((1 << NUM_SOCKETS) - 1);

  logic released;  // the init phase's broadcast Resume has left

  always_ff @(posedge clk) begin
    if (!rst_n) released <= 1'b0;
    else if (sent_resume && tx_flit.dst == AllSockets) released <= 1'b1;
  end

  // CUT-OFF HOLDER
  // Flags of the open tenure as the sequencer sees them, then one cycle later
  // when its phase shows the action taken.
  socket_t      holder_socket;
  logic         holder_restart;
  logic         holder_unlock;
  logic         tenure_granted;
  logic         tenure_lost;
  logic         tenure_unlocked;
  logic         was_granted;
  logic         was_lost;
  logic         was_unlocked;
  logic         was_clear;
  seq_phase_e   was_phase;
  socket_mask_t link_up_q;

  assign holder_socket = holder[RequesterW-1-:SocketW];
  assign holder_restart = holder_socket != '0 && int'(holder_socket) < NUM_SOCKETS &&
      phase inside {PhaseStop, PhaseHold, PhaseFlush, PhaseAbort} &&
      ((rx_valid[holder_socket] && rx_msg[holder_socket].mtype == MsgInit) ||
       (link_up_q[holder_socket] && !link_up[holder_socket]));
  assign holder_unlock = rx_valid[holder_socket] && rx_msg[holder_socket].epoch == epoch &&
      ((rx_msg[holder_socket].mtype == MsgUnlock && phase inside {PhaseHold, PhaseAbort}) ||
       (rx_msg[holder_socket].mtype == MsgAbortAck && rx_msg[holder_socket].committed &&
        phase == PhaseAbort));

  always_ff @(posedge clk) begin
    if (!rst_n || phase == PhaseIdle) begin
      tenure_granted  <= 1'b0;
      tenure_lost     <= 1'b0;
      tenure_unlocked <= 1'b0;
    end else begin
      if (phase == PhaseHold) tenure_granted <= 1'b1;
      if (holder_restart) tenure_lost <= 1'b1;
      if (holder_unlock) tenure_unlocked <= 1'b1;
    end
    link_up_q    <= rst_n ? link_up : '0;
    was_granted  <= tenure_granted;
    was_lost     <= tenure_lost;
    was_unlocked <= tenure_unlocked;
    was_clear    <= holder_clear;
    was_phase    <= phase;
  end

  // FLUSH AGAIN AFTER A RESTART
  // Peer 1 restarts during a flush that is never aborted. Unless the flush
  // watchdog expires, the flush ends only after a Flush to that peer and a
  // FlushAck from it that followed. A restart in the cycle in which the flush
  // ends is covered by the Resume already queued.
  logic again_on;
  logic again_pending;
  logic again_owed;
  logic again_sent;
  logic again_expired;

  assign again_on = phase == PhaseFlush && flush_again;

  always_ff @(posedge clk) begin
    if (!rst_n || !again_on) begin
      again_pending <= 1'b0;
      again_owed    <= 1'b0;
      again_sent    <= 1'b0;
      again_expired <= 1'b0;
    end else begin
      again_pending <= (rx_valid[1] && rx_msg[1].mtype == MsgInit) || (link_up_q[1] && !link_up[1]);
      if (abort_req) again_expired <= 1'b1;
      if (again_pending) begin
        again_owed <= 1'b1;
        again_sent <= 1'b0;
      end else if (again_sent && rx_valid[1] && rx_msg[1].mtype == MsgFlushAck &&
                   rx_msg[1].epoch == epoch) begin
        again_owed <= 1'b0;
        again_sent <= 1'b0;
      end else if (tx_valid && tx_ready && tx_flit.msg.mtype == MsgFlush && tx_flit.dst[1]) begin
        again_sent <= again_owed;
      end
    end
  end

  // A restarted peer answers no Flush that it has not yet been sent
  always_comb begin
    if ((again_pending || (again_owed && !again_sent)) && rx_valid[1])
      assume (rx_msg[1].mtype != MsgFlushAck);
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (take) assert (pick_valid);
      if (take) assert (phase == PhaseIdle);
      if (take) assert (!taken);
      if (sent_stop) assert (!open);
      if (was_init && phase != PhaseInit && !was_acked) assert (timer_t'(was_cycles) >= was_limit);
      if (was_init && phase != PhaseInit)
        assert (phase == (!was_acked || was_debt ? PhaseFlush : PhaseIdle));
      if (sent_stop) assert (released);
      if (sent_resume && !released) assert (tx_flit.dst == AllSockets);
      if (tx_valid && tx_flit.msg.mtype inside {MsgGrant, MsgAbort}) assert (released);
      if (phase == PhaseIdle && was_phase inside {PhaseAbort, PhaseFlush} && was_granted &&
          was_lost && !was_unlocked)
        assert (was_clear);
      if (was_phase == PhaseFlush && phase == PhaseIdle && again_owed)
        assert (again_expired || $past(abort_req));
    end
  end
endmodule

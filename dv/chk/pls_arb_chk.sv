// Bound assertions for the lock arbiter.
module pls_arb_chk
  import pls_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = 4,
    parameter int unsigned SLOTS = NUM_SOCKETS * NumClusters,
    parameter int unsigned WAIT_W = 8
) (
    input logic    clk,
    input logic    rst_n,
    input socket_t socket_id,
    input socket_t master_socket,

    input logic      [MaxSockets-1:0] rx_valid,
    input lock_msg_t [MaxSockets-1:0] rx_msg,

    input logic    tx_valid,
    input logic    tx_ready,
    input msg_tx_t tx_flit,

    input logic       pick_valid,
    input requester_t pick_requester,
    input tenant_t    pick_tenant,
    input logic       take,
    input logic       drop_valid,
    input socket_t    drop_socket,

    input logic [NumTenants-1:0] eligible,
    input logic [NumTenants-1:0] deny,

    // Internal state
    input logic [SLOTS-1:0] queued,
    input logic [SLOTS-1:0] deny_pending
);

  localparam int unsigned SlotsPerSocket = SLOTS / NUM_SOCKETS;
  localparam int unsigned LocalW = $clog2(SlotsPerSocket);
  localparam int unsigned CycleW = 40;
  localparam int unsigned NumBanks = NUM_SOCKETS > 4 ? 2 : 1;
  localparam int unsigned BankSlots = SLOTS / NumBanks;
  localparam int unsigned WaitMax = (1 << WAIT_W) - 1;

  typedef logic [CycleW+SocketW-1:0] stamp_t;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic int unsigned slot_of(requester_t requester);
    return int'(requester[RequesterW-1-:SocketW]) * SlotsPerSocket + int'(requester[LocalW-1:0]);
  endfunction

  logic active;

  assign active = socket_id == master_socket;

  // REFERENCE AGE AND WAIT
  // Each queued slot gets a stamp of its arrival cycle and its socket's rank
  // among that cycle's arrivals, and counts the takes since it arrived.
  logic [CycleW-1:0] cycle_q;
  socket_t priority_q;
  stamp_t stamp_q[SLOTS];
  int unsigned takes_waited_q[SLOTS];
  logic [SLOTS-1:0] bound_lost_q;  // some tenant was ineligible while the slot waited
  logic [2:0] all_eligible_q;
  logic [NumTenants-1:0] eligible_d1_q;
  logic [NumTenants-1:0] eligible_d2_q;
  logic [NumTenants-1:0] eligible_d3_q;
  logic [NumTenants-1:0] eligible_at_pick;  // eligibility the pick was computed from
  tenant_t tenant_q[SLOTS];
  logic last_bank_q;  // bank of the last take
  logic all_eligible_recent;
  socket_t priority_now;
  logic [SLOTS-1:0] arriving;
  int unsigned pick_slot;

  assign pick_slot = slot_of(pick_requester);
  assign eligible_at_pick = NumBanks > 1 ? eligible_d3_q : eligible_d2_q;
  assign priority_now = !take ? priority_q :
      (priority_q == socket_t'(NUM_SOCKETS - 1)) ? '0 : priority_q + 1'b1;
  assign all_eligible_recent = all_eligible_q == '1 && eligible == '1;

  logic [MaxSockets-1:0] queue_arrival;

  always_comb begin
    arriving = '0;
    for (int unsigned s = 0; s < MaxSockets; s++) begin
      queue_arrival[s] = active && s < NUM_SOCKETS && rx_valid[s] &&
          rx_msg[s].mtype == MsgLockReq && !deny[rx_msg[s].tenant];
      if (queue_arrival[s]) begin
        arriving[slot_of(rx_msg[s].requester)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q        <= '0;
      priority_q     <= '0;
      all_eligible_q <= '0;
      bound_lost_q   <= '0;
      last_bank_q    <= 1'b1;
      for (int unsigned i = 0; i < SLOTS; i++) begin
        takes_waited_q[i] <= 0;
      end
    end else begin
      cycle_q        <= cycle_q + 1'b1;
      priority_q     <= priority_now;
      all_eligible_q <= {all_eligible_q[1:0], eligible == '1};
      eligible_d1_q  <= eligible;
      eligible_d2_q  <= eligible_d1_q;
      eligible_d3_q  <= eligible_d2_q;
      if (take) begin
        last_bank_q <= pick_slot >= BankSlots;
      end
      for (int unsigned i = 0; i < SLOTS; i++) begin
        if (take && queued[i]) begin
          takes_waited_q[i] <= takes_waited_q[i] + 1;
        end
        if (!all_eligible_recent) begin
          bound_lost_q[i] <= 1'b1;
        end
      end
      for (int unsigned s = 0; s < NUM_SOCKETS; s++) begin
        automatic int unsigned slot = slot_of(rx_msg[s].requester);
        if (queue_arrival[s]) begin
          stamp_q[slot] <= {
            cycle_q, socket_t'((s + NUM_SOCKETS - int'(priority_now)) % NUM_SOCKETS)
          };
          takes_waited_q[slot] <= 0;
          bound_lost_q[slot] <= !all_eligible_recent;
          tenant_q[slot] <= rx_msg[s].tenant;
        end
      end
    end
  end

  // MESSAGE PORT
  a_tx_held :
  assert property (tx_valid && !tx_ready |=> tx_valid && $stable(tx_flit));

  a_tx_deny_only :
  assert property (tx_valid |-> tx_flit.msg.mtype == MsgDeny && active);

  a_tx_to_requester :
  assert property (tx_valid |-> tx_flit.dst == socket_mask_t'(1) << tx_flit.msg.requester[RequesterW-1-:SocketW]);

  // ARRIVALS
  // A requester has one request outstanding, so its slot and its Deny entry are
  // free when it asks again. This is also what keeps the Deny store from overflowing.
  for (genvar s = 0; s < NUM_SOCKETS; s++) begin : g_arrival
    a_one_request :
    assert property (active && rx_valid[s] && rx_msg[s].mtype == MsgLockReq &&
                     !(drop_valid && drop_socket == socket_t'(s)) |->
                     !queued[slot_of(
        rx_msg[s].requester
    )] && !deny_pending[slot_of(
        rx_msg[s].requester
    )]);

    a_own_socket :
    assert property (active && rx_valid[s] && rx_msg[s].mtype == MsgLockReq |->
                     rx_msg[s].requester[RequesterW-1-:SocketW] == socket_t'(s));
  end

  a_slot_or_deny :
  assert property ((queued & deny_pending) == '0);

  // PICK AND TAKE
  a_master_only :
  assert property (!active |-> !pick_valid && !tx_valid && queued == '0 && deny_pending == '0);

  a_take_with_pick :
  assert property (take |-> pick_valid);

  a_pick_queued :
  assert property (pick_valid |-> queued[pick_slot]);

  a_no_pick_after_take :
  assert property (take |=> !pick_valid);

  // A taken request leaves its slot, so it is never granted twice
  a_taken_leaves :
  assert property (take |=> !queued[$past(pick_slot)]);

  // With every tenant eligible the pick is the oldest queued slot, so a slot
  // is taken within SLOTS takes of its arrival.
  logic older_queued;

  always_comb begin
    older_queued = 1'b0;
    for (int unsigned i = 0; i < SLOTS; i++) begin
      if (queued[i] && i != pick_slot && stamp_q[i] < stamp_q[pick_slot]) begin
        older_queued = 1'b1;
      end
    end
  end

  if (NumBanks == 1) begin : g_one_bank
    a_oldest_when_all_eligible :
    assert property (take && all_eligible_recent |-> !older_queued);
  end

  a_grant_bound :
  assert property (take && !bound_lost_q[pick_slot] |-> takes_waited_q[pick_slot] < SLOTS);

  // The pick reads the eligibility registered one cycle before it is computed
  a_pick_eligible_tenant :
  assert property (pick_valid |-> eligible_at_pick[pick_tenant]);

  // TWO BANKS
  // Each bank offers its oldest eligible head, and the head that has waited
  // more takes wins. Counts saturate at WaitMax, and a tie goes to the bank
  // that did not have the last take.
  if (NumBanks > 1) begin : g_two_banks
    int unsigned pick_wait;
    int unsigned other_best_wait;
    logic pick_bank;
    logic other_candidate;
    logic older_in_bank;
    logic other_saturated;
    logic other_unsaturated;
    logic wait_passed;

    function automatic int unsigned saturated_wait(int unsigned slot);
      return takes_waited_q[slot] < WaitMax ? takes_waited_q[slot] : WaitMax;
    endfunction

    always_comb begin
      pick_bank = pick_slot >= BankSlots;
      pick_wait = saturated_wait(pick_slot);
      other_candidate = 1'b0;
      other_best_wait = 0;
      other_saturated = 1'b0;
      other_unsaturated = 1'b0;
      older_in_bank = 1'b0;
      wait_passed = 1'b0;
      for (int unsigned i = 0; i < SLOTS; i++) begin
        if (queued[i] && i != pick_slot && eligible_at_pick[tenant_q[i]]) begin
          if (saturated_wait(i) > pick_wait) begin
            wait_passed = 1'b1;
          end
          if ((i >= BankSlots) != pick_bank) begin
            other_candidate = 1'b1;
            if (saturated_wait(i) > other_best_wait) begin
              other_best_wait = saturated_wait(i);
            end
            if (saturated_wait(i) == WaitMax) begin
              other_saturated = 1'b1;
            end else begin
              other_unsaturated = 1'b1;
            end
          end
        end
        if (queued[i] && (i >= BankSlots) == pick_bank && stamp_q[i] < stamp_q[pick_slot]) begin
          older_in_bank = 1'b1;
        end
      end
    end

    a_bank_oldest_when_all_eligible :
    assert property (take && all_eligible_recent |-> !older_in_bank);

    a_longest_wait_first :
    assert property (take |-> !wait_passed);

    // A head that saturated while its tenant was throttled comes first
    a_saturated_first :
    assert property (take && pick_wait < WaitMax |-> !other_saturated);

    a_saturated_rotate :
    assert property (take && pick_wait == WaitMax && other_saturated |-> pick_bank != last_bank_q);

    // A count of one or more means the slot was queued before the pick was computed
    a_tie_rotates :
    assert property (take && pick_wait > 0 && other_candidate && other_best_wait == pick_wait |->
                     pick_bank != last_bank_q);

    c_saturated_both :
    cover property (take && pick_wait == WaitMax && other_saturated);

    c_saturated_one :
    cover property (take && pick_wait == WaitMax && other_unsaturated && !other_saturated);
  end

  // COVERAGE
  c_same_cycle :
  cover property ($countones(arriving) > 1);

  c_same_cycle_take :
  cover property ($countones(arriving) > 1 && take);

  c_full :
  cover property (queued == '1);

  c_deny_stalled :
  cover property (tx_valid && !tx_ready && deny_pending != '0);

  c_drop_queued :
  cover property (drop_valid && queued != '0);

endmodule

bind pls_arb pls_arb_chk #(
    .NUM_SOCKETS(NUM_SOCKETS),
    .SLOTS      (SLOTS),
    .WAIT_W     (WAIT_W)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .socket_id     (socket_id),
    .master_socket (master_socket),
    .rx_valid      (msg_rx.valid),
    .rx_msg        (msg_rx.msg),
    .tx_valid      (msg_tx.valid),
    .tx_ready      (msg_tx.ready),
    .tx_flit       (msg_tx.flit),
    .pick_valid    (grant.pick_valid),
    .pick_requester(grant.pick_requester),
    .pick_tenant   (grant.pick_tenant),
    .take          (grant.take),
    .drop_valid    (grant.drop_valid),
    .drop_socket   (grant.drop_socket),
    .eligible      (budget.eligible),
    .deny          (budget.deny),
    .queued        (queued_q),
    .deny_pending  (deny_pending_q)
);

// Formal harness of the two-bank lock arbiter.
module pls_arb_banks_fv
  import pls_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = 8,
    parameter int unsigned CLUSTERS = 2,  // clusters per socket, one slot each
    parameter int unsigned WAIT_W = 4,
    parameter int unsigned TENANTS = 4,  // tenants that send LockReq
    parameter int unsigned SENDERS = 4,  // sockets of each bank that send LockReq
    parameter bit ALL_ELIGIBLE = 1'b1,
    parameter int unsigned PICK_LATENCY = 2
) (
    input logic clk,

    // FREE INPUTS
    input logic      [MaxSockets-1:0] rx_valid,
    input lock_msg_t [MaxSockets-1:0] rx_msg,
    input logic                       tx_ready,
    input logic                       take,
    input logic      [NumTenants-1:0] eligible_in
);
  localparam int unsigned Requesters = NUM_SOCKETS * CLUSTERS;
  localparam int unsigned BankRequesters = Requesters / 2;
  localparam int unsigned Senders = 2 * SENDERS * CLUSTERS;  // requesters that send LockReq
  localparam int unsigned CountW = $clog2(Senders + 1);
  localparam int unsigned WaitMax = (1 << WAIT_W) - 1;

  typedef logic [$clog2(Requesters)-1:0] index_t;
  typedef logic [WAIT_W-1:0] wait_t;

  function automatic index_t index_of(requester_t requester);
    return index_t'(requester[RequesterW-1-:SocketW] * CLUSTERS + requester[ClusterW-1:0]);
  endfunction

  function automatic logic bank_of(index_t index);
    return index >= BankRequesters;
  endfunction

  // RESET
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // UNIT
  pls_msg_rx_if msg_rx ();
  pls_chan_if #(.T(msg_tx_t)) msg_tx ();
  pls_grant_if grant ();
  pls_budget_if budget ();

  assign msg_rx.valid = rx_valid;
  assign msg_rx.msg = rx_msg;
  assign msg_tx.ready = tx_ready;
  assign grant.take = take;
  assign grant.drop_valid = 1'b0;
  assign grant.drop_socket = '0;
  assign budget.eligible = ALL_ELIGIBLE ? '1 : eligible_in & NumTenants'((1 << TENANTS) - 1);
  assign budget.deny = '0;

  pls_arb #(
      .NUM_SOCKETS(NUM_SOCKETS),
      .SLOTS      (Requesters),
      .WAIT_W     (WAIT_W)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .socket_id    ('0),
      .master_socket('0),
      .msg_rx       (msg_rx),
      .msg_tx       (msg_tx),
      .grant        (grant),
      .budget       (budget)
  );

  // SHADOW SLOTS
  logic [Requesters-1:0] queued;
  tenant_t [Requesters-1:0] queued_tenant;
  lock_class_e [Requesters-1:0] queued_class;
  wait_t [Requesters-1:0] waited;  // takes since arrival, saturating
  logic [CountW-1:0] wait_cycles;
  logic took;
  logic last_bank;  // bank of the last take
  logic [2:0][NumTenants-1:0] eligible_last;  // eligibility one to three cycles back
  requester_t took_requester;
  index_t pick_index;

  assign pick_index = index_of(grant.pick_requester);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
      waited <= '0;
      wait_cycles <= '0;
      took <= 1'b0;
      took_requester <= '0;
      last_bank <= 1'b1;
      eligible_last <= '0;
    end else begin
      for (int i = 0; i < Requesters; i++) begin
        if (take && queued[i] && waited[i] != wait_t'(WaitMax)) waited[i] <= waited[i] + 1'b1;
      end
      if (take) begin
        queued[pick_index] <= 1'b0;
        last_bank <= bank_of(pick_index);
      end
      for (int s = 0; s < NUM_SOCKETS; s++) begin
        if (rx_valid[s]) begin
          queued[index_of(rx_msg[s].requester)] <= 1'b1;
          queued_tenant[index_of(rx_msg[s].requester)] <= rx_msg[s].tenant;
          queued_class[index_of(rx_msg[s].requester)] <= rx_msg[s].lclass;
          waited[index_of(rx_msg[s].requester)] <= '0;
        end
      end
      if (|queued && !grant.pick_valid && !take) wait_cycles <= wait_cycles + 1'b1;
      else wait_cycles <= '0;
      took <= take;
      eligible_last <= {eligible_last[1:0], budget.eligible};
      took_requester <= grant.pick_requester;
    end
  end

  // Grant bound, counting the takes of other requesters since arrival
  if (ALL_ELIGIBLE) begin : g_bound
    logic [Requesters-1:0][CountW-1:0] takes_seen;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        takes_seen <= '0;
      end else begin
        for (int i = 0; i < Requesters; i++) begin
          if (take && queued[i] && index_t'(i) != pick_index) takes_seen[i] <= takes_seen[i] + 1'b1;
        end
        for (int s = 0; s < NUM_SOCKETS; s++) begin
          if (rx_valid[s]) takes_seen[index_of(rx_msg[s].requester)] <= '0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        for (int i = 0; i < Requesters; i++) begin
          if (queued[i]) assert (takes_seen[i] < Senders);
        end
        assert (wait_cycles <= PICK_LATENCY);
      end
    end
  end

  // ENVIRONMENT
  always_comb begin
    for (int s = 0; s < MaxSockets; s++) begin
      if (rx_valid[s]) begin
        assume (s < NUM_SOCKETS && s % 4 < SENDERS);
        assume (rx_msg[s].mtype == MsgLockReq);
        assume (rx_msg[s].src == socket_t'(s));
        assume (rx_msg[s].requester[RequesterW-1-:SocketW] == socket_t'(s));
        assume (rx_msg[s].requester[ClusterW-1:0] < CLUSTERS);
        assume (rx_msg[s].tenant < TENANTS);
        assume (rx_msg[s].lclass != 2'd3);
        assume (!queued[index_of(rx_msg[s].requester)]);
      end
    end
    if (take) assume (grant.pick_valid);
    if (!rst_n) assume (!take && rx_valid == '0);
  end

  // PICK ORDER
  // At a take, no eligible queued request has waited longer than the pick,
  // and an equal wait in the other bank means the pick's bank did not have
  // the last take. The pick was computed from the eligibility three cycles
  // back. A wait of zero is left out of the tie, because a request that has
  // seen no take may have arrived after the pick was computed.
  logic wait_passed;
  logic tie_lost;
  logic other_saturated;
  logic other_unsaturated;

  always_comb begin
    wait_passed = 1'b0;
    tie_lost = 1'b0;
    other_saturated = 1'b0;
    other_unsaturated = 1'b0;
    for (int i = 0; i < Requesters; i++) begin
      if (queued[i] && index_t'(i) != pick_index && eligible_last[2][queued_tenant[i]]) begin
        if (waited[i] > waited[pick_index]) wait_passed = 1'b1;
        if (bank_of(index_t'(i)) != bank_of(pick_index)) begin
          if (waited[i] == waited[pick_index] && waited[i] != '0 && bank_of(
                  pick_index
              ) == last_bank) begin
            tie_lost = 1'b1;
          end
          if (waited[i] == wait_t'(WaitMax)) other_saturated = 1'b1;
          else other_unsaturated = 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (grant.pick_valid) begin
        assert (grant.pick_requester[RequesterW-1-:SocketW] < NUM_SOCKETS);
        assert (grant.pick_requester[ClusterW-1:0] < CLUSTERS);
        assert (queued[pick_index]);
        assert (grant.pick_tenant == queued_tenant[pick_index]);
        assert (grant.pick_class == queued_class[pick_index]);
        assert (eligible_last[2][grant.pick_tenant]);
      end
      if (took && grant.pick_valid) assert (grant.pick_requester != took_requester);
      if (take && !ALL_ELIGIBLE) begin
        assert (!wait_passed);
        assert (!tie_lost);
        if (waited[pick_index] != wait_t'(WaitMax)) assert (!other_saturated);
      end
      assert (!msg_tx.valid);
    end
  end

  // A saturated head against an unsaturated one, and one in each bank
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (take && waited[pick_index] == wait_t'(WaitMax) && other_unsaturated &&
             !other_saturated);
      cover (take && waited[pick_index] == wait_t'(WaitMax) && other_saturated);
      cover (take && waited[pick_index] == wait_t'(WaitMax) && other_saturated && bank_of(
          pick_index
      ) == 1'b0);
      cover (take && waited[pick_index] == wait_t'(WaitMax) && other_saturated && bank_of(
          pick_index
      ) == 1'b1);
    end
  end
endmodule

// Formal harness of the lock arbiter.
module pls_arb_fv
  import pls_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = 2,
    parameter int unsigned CLUSTERS = 2,  // clusters per socket that send LockReq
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
  localparam int unsigned CountW = $clog2(Requesters + 1);

  typedef logic [$clog2(Requesters)-1:0] index_t;

  function automatic index_t index_of(requester_t requester);
    return index_t'(requester[RequesterW-1-:SocketW] * CLUSTERS + requester[ClusterW-1:0]);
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
  assign budget.eligible = ALL_ELIGIBLE ? '1 : eligible_in;
  assign budget.deny = '0;

  pls_arb #(
      .NUM_SOCKETS(NUM_SOCKETS)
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
  logic [Requesters-1:0][CountW-1:0] takes_seen;  // takes of other requesters since arrival
  logic [CountW-1:0] wait_cycles;
  logic took;
  logic [1:0][NumTenants-1:0] eligible_last;  // eligibility one and two cycles back
  requester_t took_requester;
  index_t pick_index;

  assign pick_index = index_of(grant.pick_requester);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
      takes_seen <= '0;
      wait_cycles <= '0;
      took <= 1'b0;
      took_requester <= '0;
      eligible_last <= '0;
    end else begin
      for (int i = 0; i < Requesters; i++) begin
        if (take && queued[i] && index_t'(i) != pick_index) takes_seen[i] <= takes_seen[i] + 1'b1;
      end
      if (take) queued[pick_index] <= 1'b0;
      for (int s = 0; s < NUM_SOCKETS; s++) begin
        if (rx_valid[s]) begin
          queued[index_of(rx_msg[s].requester)] <= 1'b1;
          queued_tenant[index_of(rx_msg[s].requester)] <= rx_msg[s].tenant;
          queued_class[index_of(rx_msg[s].requester)] <= rx_msg[s].lclass;
          takes_seen[index_of(rx_msg[s].requester)] <= '0;
        end
      end
      if (|queued && !grant.pick_valid && !take) wait_cycles <= wait_cycles + 1'b1;
      else wait_cycles <= '0;
      took <= take;
      eligible_last <= {eligible_last[0], budget.eligible};
      took_requester <= grant.pick_requester;
    end
  end

  // ENVIRONMENT
  always_comb begin
    for (int s = 0; s < MaxSockets; s++) begin
      if (rx_valid[s]) begin
        assume (s < NUM_SOCKETS);
        assume (rx_msg[s].mtype == MsgLockReq);
        assume (rx_msg[s].src == socket_t'(s));
        assume (rx_msg[s].requester[RequesterW-1-:SocketW] == socket_t'(s));
        assume (rx_msg[s].requester[ClusterW-1:0] < CLUSTERS);
        assume (rx_msg[s].lclass != 2'd3);
        assume (!queued[index_of(rx_msg[s].requester)]);
      end
    end
    if (take) assume (grant.pick_valid);
    if (!rst_n) assume (!take && rx_valid == '0);
  end

  // PROPERTIES
  // The pick is checked against the eligibility of two cycles back, because the
  // arbiter samples eligibility and then registers its pick.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (grant.pick_valid) begin
        assert (grant.pick_requester[RequesterW-1-:SocketW] < NUM_SOCKETS);
        assert (grant.pick_requester[ClusterW-1:0] < CLUSTERS);
        assert (queued[pick_index]);
        assert (grant.pick_tenant == queued_tenant[pick_index]);
        assert (grant.pick_class == queued_class[pick_index]);
        assert (eligible_last[1][grant.pick_tenant]);
      end
      if (took && grant.pick_valid) assert (grant.pick_requester != took_requester);
      for (int i = 0; i < Requesters; i++) begin
        if (ALL_ELIGIBLE && queued[i]) assert (takes_seen[i] < Requesters);
      end
      if (ALL_ELIGIBLE) assert (wait_cycles <= PICK_LATENCY);
      assert (!msg_tx.valid);
    end
  end
endmodule

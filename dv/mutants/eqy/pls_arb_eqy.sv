// Flat-port wrapper of the lock arbiter for equivalence runs.
module pls_arb_eqy
  import pls_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  socket_t                      socket_id,
    input  socket_t                      master_socket,
    input  logic        [MaxSockets-1:0] rx_valid,
    input  lock_msg_t   [MaxSockets-1:0] rx_msg,
    output logic                         tx_valid,
    input  logic                         tx_ready,
    output msg_tx_t                      tx_flit,
    output logic                         pick_valid,
    output requester_t                   pick_requester,
    output tenant_t                      pick_tenant,
    output lock_class_e                  pick_class,
    input  logic                         take,
    input  logic                         drop_valid,
    input  socket_t                      drop_socket,
    input  logic        [NumTenants-1:0] eligible,
    input  logic        [NumTenants-1:0] deny
);

  pls_msg_rx_if msg_rx ();
  pls_chan_if #(.T(msg_tx_t)) msg_tx ();
  pls_grant_if grant ();
  pls_budget_if budget ();

  assign msg_rx.valid = rx_valid;
  assign msg_rx.msg = rx_msg;
  assign tx_valid = msg_tx.valid;
  assign tx_flit = msg_tx.flit;
  assign msg_tx.ready = tx_ready;
  assign pick_valid = grant.pick_valid;
  assign pick_requester = grant.pick_requester;
  assign pick_tenant = grant.pick_tenant;
  assign pick_class = grant.pick_class;
  assign grant.take = take;
  assign grant.drop_valid = drop_valid;
  assign grant.drop_socket = drop_socket;
  assign budget.eligible = eligible;
  assign budget.deny = deny;

  pls_arb #(
      .NUM_SOCKETS(NUM_SOCKETS)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .socket_id    (socket_id),
      .master_socket(master_socket),
      .msg_rx       (msg_rx),
      .msg_tx       (msg_tx),
      .grant        (grant),
      .budget       (budget)
  );

endmodule

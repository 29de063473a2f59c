// Synthesis shell of the eight-socket arbiter with its Deny channel flattened.
module pls_arb8_syn
  import pls_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = 8
) (
    input logic    clk,
    input logic    rst_n,
    input socket_t socket_id,
    input socket_t master_socket,

    output logic    msg_tx_valid,
    input  logic    msg_tx_ready,
    output msg_tx_t msg_tx_flit,

    pls_msg_rx_if.consumer msg_rx,
    pls_grant_if.arb       grant,
    pls_budget_if.arb      budget
);

  if (MaxSockets != 8) begin : g_bad_size
    $error("pls_arb8_syn: build with PLS_MAX_SOCKETS=8");
  end

  pls_chan_if #(.T(msg_tx_t)) msg_tx ();

  assign msg_tx_valid = msg_tx.valid;
  assign msg_tx_flit  = msg_tx.flit;
  assign msg_tx.ready = msg_tx_ready;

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

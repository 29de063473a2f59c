// Synthesis shell of the locked-operation executor with its channels flattened.
module pls_rmw_syn
  import pls_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input socket_t socket_id,
    input socket_t master_socket,
    input timer_t  access_timeout,

    pls_exec_if.rmw        exec,
    pls_msg_rx_if.consumer msg_rx,
    pls_holder_if.rmw      holder,
    pls_event_if.rmw       events,

    output logic    msg_tx_valid,
    input  logic    msg_tx_ready,
    output msg_tx_t msg_tx_flit,

    output logic     fb_req_valid,
    input  logic     fb_req_ready,
    output fab_req_t fb_req_flit,

    input  logic     fb_rsp_valid,
    output logic     fb_rsp_ready,
    input  fab_rsp_t fb_rsp_flit,

    input  logic      fb_din_valid,
    output logic      fb_din_ready,
    input  fab_data_t fb_din_flit
);

  pls_chan_if #(.T(msg_tx_t)) msg_tx ();
  pls_chan_if #(.T(fab_req_t)) fb_req ();
  pls_chan_if #(.T(fab_rsp_t)) fb_rsp ();
  pls_chan_if #(.T(fab_data_t)) fb_din ();

  assign msg_tx_valid = msg_tx.valid;
  assign msg_tx_flit  = msg_tx.flit;
  assign msg_tx.ready = msg_tx_ready;

  assign fb_req_valid = fb_req.valid;
  assign fb_req_flit  = fb_req.flit;
  assign fb_req.ready = fb_req_ready;

  assign fb_rsp.valid = fb_rsp_valid;
  assign fb_rsp.flit  = fb_rsp_flit;
  assign fb_rsp_ready = fb_rsp.ready;

  assign fb_din.valid = fb_din_valid;
  assign fb_din.flit  = fb_din_flit;
  assign fb_din_ready = fb_din.ready;

  pls_rmw u_rmw (
      .clk           (clk),
      .rst_n         (rst_n),
      .socket_id     (socket_id),
      .master_socket (master_socket),
      .access_timeout(access_timeout),
      .exec          (exec),
      .msg_rx        (msg_rx),
      .msg_tx        (msg_tx),
      .holder        (holder),
      .events        (events),
      .fb_req        (fb_req),
      .fb_rsp        (fb_rsp),
      .fb_din        (fb_din)
  );

endmodule

// Synthesis shell of the lock intake with its channels flattened.
module pls_intake_syn
  import pls_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input socket_t                         socket_id,
    input socket_t                         master_socket,
    input tenant_policy_t [NumTenants-1:0] policy,

    input  logic     [NumClusters-1:0] lock_req_valid,
    output logic     [NumClusters-1:0] lock_req_ready,
    input  fab_req_t [NumClusters-1:0] lock_req_flit,
    output logic     [NumClusters-1:0] lock_rsp_valid,
    input  logic     [NumClusters-1:0] lock_rsp_ready,
    output fab_rsp_t [NumClusters-1:0] lock_rsp_flit,

    output logic    msg_tx_valid,
    input  logic    msg_tx_ready,
    output msg_tx_t msg_tx_flit,

    pls_msg_rx_if.consumer msg_rx,
    pls_linkstat_if.mon    linkstat,
    pls_exec_if.intake     exec,
    pls_event_if.intake    events
);

  pls_chan_if #(.T(fab_req_t)) lock_req[NumClusters] ();
  pls_chan_if #(.T(fab_rsp_t)) lock_rsp[NumClusters] ();
  pls_chan_if #(.T(msg_tx_t)) msg_tx ();

  for (genvar c = 0; c < NumClusters; c++) begin : g_cluster
    assign lock_req[c].valid = lock_req_valid[c];
    assign lock_req[c].flit  = lock_req_flit[c];
    assign lock_req_ready[c] = lock_req[c].ready;
    assign lock_rsp_valid[c] = lock_rsp[c].valid;
    assign lock_rsp_flit[c]  = lock_rsp[c].flit;
    assign lock_rsp[c].ready = lock_rsp_ready[c];
  end

  assign msg_tx_valid = msg_tx.valid;
  assign msg_tx_flit  = msg_tx.flit;
  assign msg_tx.ready = msg_tx_ready;

  pls_intake u_intake (
      .clk          (clk),
      .rst_n        (rst_n),
      .socket_id    (socket_id),
      .master_socket(master_socket),
      .policy       (policy),
      .lock_req     (lock_req),
      .lock_rsp     (lock_rsp),
      .msg_tx       (msg_tx),
      .msg_rx       (msg_rx),
      .linkstat     (linkstat),
      .exec         (exec),
      .events       (events)
  );

endmodule
